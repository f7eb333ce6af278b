"""Weight stream packer and expected decoder outputs, written from the interface specification."""

import random

PACK_2BIT, PACK_5T, PACK_3OF4 = 0, 1, 2
SCALE_TENSOR, SCALE_ROW, SCALE_GROUP = 0, 1, 2
GPB = {PACK_2BIT: 64, PACK_5T: 80, PACK_3OF4: 96}
BEAT = 64

# Tile command fields: name -> (bit position, width)
TC = {
    "slot": (0, 1), "rb": (1, 8), "rows": (9, 9), "slice": (18, 7), "k0": (25, 15),
    "kw": (40, 9), "groups": (49, 7), "packed": (56, 1), "lrows": (57, 9), "pack": (66, 2),
    "smode": (68, 2), "batch": (70, 4), "rb_first": (74, 1), "rb_last": (75, 1),
    "job_first": (76, 1), "job_last": (77, 1), "ms_beats": (78, 5), "mo_beats": (83, 4),
    "mr_beats": (87, 6), "wt_beats": (93, 9),
}
JI_W = 309
JI_W_ADDR = 45
JI_W_LEN = 85

ERR_READ, ERR_CODE, ERR_SHORT, ERR_LONG = 0x20, 0x21, 0x22, 0x23
ERR_SCALE, ERR_RES_INDEX, ERR_RES_NAN = 0x24, 0x25, 0x26

# Engine trit coding in lane rows.
LANE_CODE = {0: 0b00, 1: 0b01, -1: 0b11}


def ceil_div(a, b):
    return -(-a // b)


# DECODE, AS THE SPECIFICATION STATES IT

def spec_decode_2bit(code):
    """Return the trit of a two-bit code, or None if illegal."""
    return None if code == 3 else code - 1


def spec_decode_5t(byte):
    """Return the five trits of a byte, digit i first, or None if illegal."""
    if byte >= 243:
        return None
    return [(byte // 3 ** i) % 3 - 1 for i in range(5)]


def spec_decode_3of4(code):
    """Return the four trits of a three-of-four code."""
    zero = code & 3
    trits = []
    m = 0
    for pos in range(4):
        if pos == zero:
            trits.append(0)
        else:
            trits.append(-1 if (code >> (2 + m)) & 1 else 1)
            m += 1
    return trits


# ENCODE

def enc_5t(trits):
    return sum((t + 1) * 3 ** i for i, t in enumerate(trits))


def enc_3of4(trits):
    zero = trits.index(0)
    code = zero
    m = 0
    for pos in range(4):
        if pos != zero:
            if trits[pos] < 0:
                code |= 1 << (2 + m)
            m += 1
    return code


def lane_group(trits):
    return sum(LANE_CODE[t] << (2 * j) for j, t in enumerate(trits))


def tc_word(fields):
    word = 0
    for name, (pos, width) in TC.items():
        value = fields.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word |= value << pos
    return word


def job_info_word(w_addr, w_len):
    return (w_addr << JI_W_ADDR) | (w_len << JI_W_LEN)


def random_bf16_finite(rng):
    return (rng.getrandbits(1) << 15) | (rng.randrange(255) << 7) | rng.getrandbits(7)


def random_residual(rng):
    """A legal residual entry: empty with any index, or an index below 384 and a non-NaN value."""
    if rng.random() < 0.3:
        return rng.randrange(512)
    while True:
        value = rng.randrange(1, 256)
        if value & 0x7F != 0x7F:
            return rng.randrange(384) | (value << 9)


class Tile:
    pass


def job_tiles(n, k, pack, smode, affine, residuals, build_r, slot):
    tiles = []
    blocks = ceil_div(n, 256)
    slices = ceil_div(k, 384)
    for b in range(blocks):
        rows = min(256, n - 256 * b)
        for s in range(slices):
            t = Tile()
            t.rows = rows
            t.k0 = 384 * s
            t.kw = min(384, k - t.k0)
            t.g = ceil_div(t.kw, 4)
            t.c = ceil_div(t.kw, 128)
            t.packed = t.g <= 32
            t.lrows = ceil_div(rows, 3) if t.packed else rows
            t.pack = pack
            if smode == SCALE_TENSOR:
                t.s = 1 if (b, s) == (0, 0) else 0
            elif smode == SCALE_ROW:
                t.s = rows if s == slices - 1 else 0
            else:
                t.s = rows * t.c
            t.ms = ceil_div(t.s, 32)
            t.mo = ceil_div(t.s, 64) if (build_r and affine) else 0
            t.mr = ceil_div(rows, 7) if (build_r and residuals) else 0
            t.wt = ceil_div(rows * t.g, GPB[pack])
            t.slot = slot
            t.fields = dict(
                slot=slot, rb=b, rows=rows, slice=s, k0=t.k0, kw=t.kw, groups=t.g,
                packed=int(t.packed), lrows=t.lrows, pack=pack, smode=smode, batch=1,
                rb_first=int(s == 0), rb_last=int(s == slices - 1),
                job_first=int(b == 0 and s == 0), job_last=int(b == blocks - 1 and s == slices - 1),
                ms_beats=t.ms, mo_beats=t.mo, mr_beats=t.mr, wt_beats=t.wt)
            t.tc = tc_word(t.fields)
            tiles.append(t)
    return tiles


class Job:
    """One job's tiles, beats and the outputs a correct decoder gives."""

    def __init__(self, rng, n, k, pack, smode=SCALE_ROW, affine=False, residuals=False,
                 build_r=1, slot=0, w_addr=None, group_source=None):
        self.rng = rng
        self.slot = slot
        self.tiles = job_tiles(n, k, pack, smode, affine, residuals, build_r, slot)
        self.w_addr = w_addr if w_addr is not None else rng.getrandbits(34) << 6
        self.beats = []       # bytearray(64) each
        self.resp = []
        self.kind = []        # (tile index, part, index within part)
        self.lr = []          # (value, max source beat, tile index)
        self.sc = []          # (value, beat)
        self.of = []
        self.rs = []
        self.tile_last_beat = []
        self.group_source = group_source
        # Half of the jobs fill padding with codes and entries that would fail a check.
        self.hostile = rng.random() < 0.5
        for ti, t in enumerate(self.tiles):
            self._pack_tile(ti, t)
        self.layout_len = BEAT * len(self.beats)
        self.w_len = self.layout_len
        self.last_index = len(self.beats) - 1
        self.extra = 0
        self.error = None      # (beat index, code, loc)

    # STREAM BUILD

    def _new_beat(self, ti, part, index):
        self.beats.append(bytearray(self.rng.getrandbits(8) for _ in range(BEAT)))
        self.resp.append(0)
        self.kind.append((ti, part, index))
        return len(self.beats) - 1

    def _pack_tile(self, ti, t):
        rng = self.rng
        for i in range(t.ms):
            bi = self._new_beat(ti, "scale", i)
            beat = self.beats[bi]
            for j in range(32):
                if 32 * i + j < t.s:
                    beat[2 * j:2 * j + 2] = random_bf16_finite(rng).to_bytes(2, "little")
                elif self.hostile:
                    beat[2 * j:2 * j + 2] = (0x7F80 | rng.getrandbits(7)).to_bytes(2, "little")
            self.sc.append((bytes(beat), bi))
        for i in range(t.mo):
            bi = self._new_beat(ti, "offset", i)
            self.of.append((bytes(self.beats[bi]), bi))
        for i in range(t.mr):
            bi = self._new_beat(ti, "resid", i)
            word = int.from_bytes(self.beats[bi], "little")
            for m in range(7):
                for e in range(4):
                    base = 68 * m + 17 * e
                    if 7 * i + m < t.rows:
                        entry = random_residual(rng)
                    elif self.hostile:
                        entry = 511 | (0x7F << 9)
                    else:
                        continue
                    word &= ~(((1 << 17) - 1) << base)
                    word |= entry << base
            self.beats[bi][:] = word.to_bytes(BEAT, "little")
            self.rs.append((bytes(self.beats[bi]), bi))
        self._pack_weights(ti, t)
        self.tile_last_beat.append(len(self.beats) - 1)

    def _pack_weights(self, ti, t):
        rng = self.rng
        gpb = GPB[t.pack]
        total = t.rows * t.g
        groups = []
        for i in range(total):
            if self.group_source is not None:
                groups.append(self.group_source(i))
            elif t.pack == PACK_3OF4:
                groups.append(spec_decode_3of4(rng.randrange(32)))
            else:
                groups.append([rng.randrange(3) - 1 for _ in range(4)])
        first = len(self.beats)
        for b in range(t.wt):
            bi = self._new_beat(ti, "weight", b)
            beat = self.beats[bi]
            lo = b * gpb
            valid = min(gpb, total - lo)
            if self.hostile and t.pack != PACK_3OF4:
                beat[:] = bytes([0xFF]) * BEAT
            if t.pack == PACK_2BIT:
                for p in range(valid):
                    beat[p] = sum((tr + 1) << (2 * j) for j, tr in enumerate(groups[lo + p]))
            elif t.pack == PACK_5T:
                trits = [tr for p in range(valid) for tr in groups[lo + p]]
                for q in range(ceil_div(len(trits), 5)):
                    digits = trits[5 * q:5 * q + 5]
                    digits += [rng.randrange(3) - 1 for _ in range(5 - len(digits))]
                    beat[q] = enc_5t(digits)
            else:
                word = int.from_bytes(beat, "little")
                for p in range(valid):
                    base = 64 * (p // 12) + 5 * (p % 12)
                    word &= ~(0x1F << base)
                    word |= enc_3of4(groups[lo + p]) << base
                beat[:] = word.to_bytes(BEAT, "little")

        def beat_of(i):
            return first + i // gpb

        if t.packed:
            for m in range(t.lrows):
                value = 0
                last = 0
                for j in range(3):
                    r = 3 * m + j
                    if r >= t.rows:
                        break
                    for g in range(t.g):
                        value |= lane_group(groups[r * t.g + g]) << (8 * (32 * j + g))
                    last = max(last, beat_of(r * t.g + t.g - 1))
                self.lr.append((value, last, ti))
        else:
            for r in range(t.rows):
                value = 0
                for g in range(t.g):
                    value |= lane_group(groups[r * t.g + g]) << (8 * g)
                self.lr.append((value, beat_of(r * t.g + t.g - 1), ti))

    # ERRORS

    def set_error(self, beat, code, loc):
        if self.error is None or beat < self.error[0]:
            self.error = (beat, code, loc)

    def addr(self, beat):
        return (self.w_addr + BEAT * beat) % (1 << 40)

    def beats_of(self, part):
        return [i for i, (ti, p, _) in enumerate(self.kind) if p == part]

    def inject_resp(self, beat):
        self.resp[beat] = 2
        self.set_error(beat, ERR_READ, self.addr(beat))

    def valid_groups(self, beat):
        ti, _, index = self.kind[beat]
        t = self.tiles[ti]
        return min(GPB[t.pack], t.rows * t.g - index * GPB[t.pack]), t

    def inject_code(self, beat, position=None):
        """Make one code of a weight beat illegal and return its byte offset."""
        valid, t = self.valid_groups(beat)
        rng = self.rng
        if t.pack == PACK_2BIT:
            p = rng.randrange(valid) if position is None else position
            j = rng.randrange(4)
            self.beats[beat][p] |= 3 << (2 * j)
            q = p
        elif t.pack == PACK_5T:
            checked = [q for q in range(64) if 5 * q < 4 * valid]
            q = rng.choice(checked) if position is None else position
            self.beats[beat][q] = rng.randrange(243, 256)
        else:
            raise ValueError("three-of-four has no illegal code")
        self.set_error(beat, ERR_CODE, self.addr(beat) + q)
        return q

    def inject_scale(self, beat):
        ti, _, index = self.kind[beat]
        t = self.tiles[ti]
        valid = min(32, t.s - 32 * index)
        j = self.rng.randrange(valid)
        value = 0x7F80 | (self.rng.getrandbits(1) << 15) | self.rng.getrandbits(7)
        self.beats[beat][2 * j:2 * j + 2] = value.to_bytes(2, "little")
        self.set_error(beat, ERR_SCALE, self.addr(beat) + 2 * j)

    def inject_residual(self, beat, nan):
        ti, _, index = self.kind[beat]
        t = self.tiles[ti]
        m = self.rng.randrange(min(7, t.rows - 7 * index))
        e = self.rng.randrange(4)
        base = 68 * m + 17 * e
        if nan:
            entry = self.rng.randrange(384) | ((0x7F | (self.rng.getrandbits(1) << 7)) << 9)
        else:
            value = self.rng.randrange(1, 256)
            entry = self.rng.randrange(384, 512) | (value << 9)
        word = int.from_bytes(self.beats[beat], "little")
        word &= ~(((1 << 17) - 1) << base)
        word |= entry << base
        self.beats[beat][:] = word.to_bytes(BEAT, "little")
        code = ERR_RES_NAN if nan else ERR_RES_INDEX
        if not nan and (entry >> 9) & 0x7F == 0x7F:
            code = ERR_RES_INDEX
        self.set_error(beat, code, self.addr(beat) + base // 8)

    def make_short(self, missing):
        self.w_len = self.layout_len - BEAT * missing
        self.last_index = len(self.beats) - 1 - missing
        # the first missing beat is the one in error, so every beat read is taken
        self.set_error(self.last_index + 1, ERR_SHORT, (self.w_addr + self.w_len) % (1 << 40))

    def make_long(self, extra):
        self.extra = extra
        self.w_len = self.layout_len + BEAT * extra
        for _ in range(extra):
            self.beats.append(bytearray(self.rng.getrandbits(8) for _ in range(BEAT)))
            self.resp.append(0)
            self.kind.append((None, "extra", 0))
        self.last_index = len(self.beats) - 1
        self.set_error(len(self.beats) - 1 - extra, ERR_LONG,
                       (self.w_addr + self.layout_len) % (1 << 40))

    # EXPECTED OUTPUTS

    def stream(self):
        """Beats as (data, resp, last) up to and including the one marked last."""
        out = []
        for i in range(self.last_index + 1):
            out.append((int.from_bytes(self.beats[i], "little"), self.resp[i], int(i == self.last_index)))
        return out

    def expected(self):
        limit = self.error[0] if self.error else len(self.beats)
        lr = [v for v, b, _ in self.lr if b < limit]
        sc = [int.from_bytes(v, "little") for v, b in self.sc if b < limit]
        of = [int.from_bytes(v, "little") for v, b in self.of if b < limit]
        rs = [int.from_bytes(v, "little") for v, b in self.rs if b < limit]
        st = []
        for ti, lb in enumerate(self.tile_last_beat):
            if self.error and lb >= self.error[0]:
                st.append((self.slot, self.error[1], self.error[2]))
                break
            st.append((self.slot, 0, 0))
        return lr, sc, of, rs, st
