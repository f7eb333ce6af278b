"""Reference of the lookup-accumulate array, written from the microarchitecture note."""

import os

import numpy as np

TILE_ROWS = 256
SLICE_K = 384
SLICE_GROUPS = 96
LANES = int(os.environ.get("LANES", "96"))
BUILD_R = int(os.environ.get("BUILD_R", "0"))
QUARTERS = SLICE_GROUPS // LANES  # passes per tile and token
THIRD_LANES = 32
ENTRY_BITS = 10
ACC_W = 40 if BUILD_R else 32
FRAC_W = 9 if BUILD_R else 0
# Build R sums stay below 2^25 with 9 fraction bits, so the entries of a test
# are drawn to keep every span inside that range.
FIXED_LIMIT = 1 << (25 + FRAC_W)

SCALE_TENSOR = 0
SCALE_ROW = 1
SCALE_GROUP = 2

# Tile command fields: (offset, width)
TC_FIELDS = {
    "slot": (0, 1),
    "rb": (1, 8),
    "rows": (9, 9),
    "slice": (18, 7),
    "k0": (25, 15),
    "kw": (40, 9),
    "groups": (49, 7),
    "packed": (56, 1),
    "lrows": (57, 9),
    "pack": (66, 2),
    "smode": (68, 2),
    "batch": (70, 4),
    "rb_first": (74, 1),
    "rb_last": (75, 1),
    "job_first": (76, 1),
    "job_last": (77, 1),
}

TRIT_CODE = {0: 0b00, 1: 0b01, -1: 0b11}


def pack_fields(values):
    word = 0
    for name, value in values.items():
        offset, width = TC_FIELDS[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << offset
    return word


def balanced_ternary(value):
    """Digits t0..t3 in -1..1 with value = sum t_j * 3^j."""
    digits = []
    for _ in range(4):
        rem = value % 3
        if rem == 2:
            rem = -1
        digits.append(rem)
        value = (value - rem) // 3
    assert value == 0
    return digits


PATTERNS = [balanced_ternary(i) for i in range(41)]


class Tile:
    def __init__(self, job, rb, slice_index):
        self.job = job
        self.rb = rb
        self.slice = slice_index
        self.rows = min(TILE_ROWS, job.n - TILE_ROWS * rb)
        self.k0 = SLICE_K * slice_index
        self.kw = min(SLICE_K, job.k - self.k0)
        self.groups = (self.kw + 3) // 4
        self.packed = self.groups <= THIRD_LANES
        self.lrows = (self.rows + 2) // 3 if self.packed else self.rows
        self.rb_first = slice_index == 0
        self.rb_last = slice_index == job.slices - 1

    def command(self):
        return pack_fields({
            "slot": self.job.slot,
            "rb": self.rb,
            "rows": self.rows,
            "slice": self.slice,
            "k0": self.k0,
            "kw": self.kw,
            "groups": self.groups,
            "packed": int(self.packed),
            "lrows": self.lrows,
            "smode": self.job.smode,
            "batch": self.job.batch,
            "rb_first": int(self.rb_first),
            "rb_last": int(self.rb_last),
            "job_first": int(self.rb == 0 and self.slice == 0),
            "job_last": int(self.rb == self.job.row_blocks - 1 and self.rb_last),
        })

    def row_of(self, lane_row, third):
        """Tile row carried by a lane third, or None."""
        if self.packed:
            row = 3 * lane_row + third
            return row if row < self.rows else None
        return lane_row

    def lane_row_data(self, lane_row):
        data = 0
        for lane in range(SLICE_GROUPS):
            third, group = divmod(lane, THIRD_LANES)
            if self.packed:
                row = self.row_of(lane_row, third)
            else:
                row, group = lane_row, lane
            if row is None or group >= self.groups:
                continue
            n = TILE_ROWS * self.rb + row
            k = self.k0 + 4 * group
            code = 0
            for j in range(4):
                code |= TRIT_CODE[int(self.job.w[n, k + j])] << (2 * j)
            data |= code << (8 * lane)
        return data

    def table_writes(self, token, quarter=0):
        """(lane, rep, data) of the table of one pass.

        With quarters, lane g of quarter q holds group 24q + g, or for a
        packed tile group (24q + g) mod 32, which is the group that lane
        24q + g of the lane row carries.
        """
        writes = []
        if QUARTERS == 1:
            lanes = THIRD_LANES if self.packed else LANES
            rep = int(self.packed)
        else:
            lanes = LANES
            rep = 0
        for lane in range(lanes):
            group = LANES * quarter + lane
            if self.packed:
                group %= THIRD_LANES
            k = self.k0 + 4 * group
            q = [int(self.job.q[token, k + j]) for j in range(4)]
            data = 0
            for i in range(1, 41):
                entry = sum(t * v for t, v in zip(PATTERNS[i], q))
                assert -508 <= entry <= 508
                data |= (entry & 0x3FF) << (ENTRY_BITS * (i - 1))
            writes.append((lane, rep, data))
        return writes

    def third_sum(self, token, lane_row, third):
        if self.packed:
            row = self.row_of(lane_row, third)
            if row is None:
                return 0
            lo = self.k0
        else:
            row = lane_row
            lo = self.k0 + 128 * third
        n = TILE_ROWS * self.rb + row
        hi = min(lo + 128, self.k0 + 4 * self.groups)
        if hi <= lo:
            return 0
        return int(np.dot(self.job.w[n, lo:hi], self.job.q[token, lo:hi]))


class Job:
    def __init__(self, rng, n, k, batch, smode, slot=0, periodic=False, cv_extreme=False):
        self.n = n
        self.k = k
        self.batch = batch
        self.smode = smode
        self.slot = slot
        self.slices = (k + SLICE_K - 1) // SLICE_K
        self.row_blocks = (n + TILE_ROWS - 1) // TILE_ROWS
        width = self.slices * SLICE_K + 4
        # Padding trits past K are legal codes and meet q = 0.
        self.w = rng.integers(-1, 2, size=(n, width)).astype(np.int64)
        self.q = rng.integers(-127, 128, size=(batch, width)).astype(np.int64)
        if periodic:
            # every unpacked pass of a token sees the same activations, so its tables are the same
            period = 4 * LANES
            self.q = np.tile(self.q[:, :period], (1, width // period + 1))[:, :width]
        self.q[:, k:] = 0
        self.tiles = [Tile(self, rb, s) for rb in range(self.row_blocks)
                      for s in range(self.slices)]
        # correction entries of every lane row of every (tile, token), in array order
        self.cv = {}
        if BUILD_R:
            # Half of the integer range is left to the lookups. Extreme entries
            # all take the limit with one sign, so row spans grow to near 2^33.
            spans = 1 if smode == SCALE_GROUP else self.slices
            limit = (FIXED_LIMIT // 2) // (3 * spans)
            sign = 1 if rng.random() < 0.5 else -1
            for index, tile in enumerate(self.tiles):
                for token in range(batch):
                    for m in range(tile.lrows):
                        if cv_extreme:
                            entry = [sign * limit] * 3
                        else:
                            bound = min(limit, 1 << 12) if rng.random() < 0.5 else limit
                            entry = [int(v) for v in rng.integers(-bound, bound + 1, size=3)]
                        self.cv[index, token, m] = entry

    def passes(self):
        """(tile, token, quarter) in array order, one table each."""
        for tile in self.tiles:
            for token in range(self.batch):
                for quarter in range(QUARTERS):
                    yield tile, token, quarter

    def token_passes(self):
        """(tile index, tile, token) in array order."""
        for index, tile in enumerate(self.tiles):
            for token in range(self.batch):
                yield index, tile, token

    def cv_entries(self):
        """Correction entries in the order the array takes them (build R only)."""
        if not BUILD_R:
            return
        for index, tile, token in self.token_passes():
            for m in range(tile.lrows):
                yield self.cv[index, token, m]

    def lane_rows(self):
        for tile in self.tiles:
            for m in range(tile.lrows):
                yield tile.lane_row_data(m)

    def expected_bundles(self):
        """(mask, values, row, token, end) in emission order."""
        bundles = []
        acc = {}
        group_mode = self.smode == SCALE_GROUP
        for index, tile, token in self.token_passes():
            closes = group_mode or tile.rb_last
            pass_bundles = []
            for m in range(tile.lrows):
                cv = self.cv.get((index, token, m), [0, 0, 0])
                thirds = [(tile.third_sum(token, m, j) << FRAC_W) + cv[j] for j in range(3)]
                if tile.packed:
                    positions = [j for j in range(3) if tile.row_of(m, j) is not None]
                    r0 = 3 * m
                else:
                    r0 = m
                # accumulate rows
                if not group_mode:
                    if tile.packed:
                        sums = {r0 + j: thirds[j] for j in positions}
                    else:
                        sums = {r0: sum(thirds)}
                    for row, value in sums.items():
                        key = (token, TILE_ROWS * tile.rb + row)
                        base = 0 if tile.rb_first else acc[key]
                        acc[key] = base + value
                if not closes:
                    continue
                if group_mode:
                    if tile.packed:
                        mask = positions
                    else:
                        c = (tile.groups + THIRD_LANES - 1) // THIRD_LANES
                        mask = list(range(c))
                    values = {j: thirds[j] for j in mask}
                else:
                    mask = positions if tile.packed else [0]
                    values = {j: acc[(token, TILE_ROWS * tile.rb + r0 + j)] for j in mask}
                pass_bundles.append([mask, values, TILE_ROWS * tile.rb + r0, token, False])
            if not pass_bundles:
                pass_bundles.append([[], {}, None, token, False])
            pass_bundles[-1][4] = True
            bundles.extend(pass_bundles)
        return bundles
