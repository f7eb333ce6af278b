"""Bit-exact model of the build R correction entries and of the streams that feed them."""

ACC_W = 40
FRAC = 9  # fraction bits of an entry
OFS_FRAC = 6
SCALE_TENSOR, SCALE_ROW, SCALE_GROUP = 0, 1, 2
FLAG_AFFINE, FLAG_RESIDUALS = 2, 3
ROWS_PER_BEAT = 7

# FIELD POSITIONS (prs_cmd.vh)
JI = {"BATCH": 0, "N": 4, "K": 21, "PACK": 37, "SMODE": 39, "FLAGS": 41}
JI_W = 309
TC = {"SLOT": 0, "RB": 1, "ROWS": 9, "SLICE": 18, "K0": 25, "KW": 40, "GROUPS": 49,
      "PACKED": 56, "LROWS": 57, "PACK": 66, "SMODE": 68, "BATCH": 70, "RB_FIRST": 74,
      "RB_LAST": 75, "JOB_FIRST": 76, "JOB_LAST": 77, "MS_BEATS": 78, "MO_BEATS": 83,
      "MR_BEATS": 87, "WT_BEATS": 93}


DEFAULT_MIX = {"normal": 6, "empty": 2, "tail": 1, "dup": 1, "subnormal": 1, "max": 1,
               "negzero": 1}


def random_value(rng):
    """A nonempty E4M3 byte that is not NaN."""
    value = rng.randrange(1, 256)
    return value ^ 1 if value & 0x7F == 0x7F else value


def ceil_div(a, b):
    return -(-a // b)


def wrap(value, bits=ACC_W):
    return value & ((1 << bits) - 1)


def e4m3(byte):
    """E4M3 value in units of 2^-9, or None for NaN."""
    sign, exponent, mantissa = byte >> 7, (byte >> 3) & 15, byte & 7
    if exponent == 15 and mantissa == 7:
        return None
    magnitude = mantissa if exponent == 0 else (8 + mantissa) << (exponent - 1)
    return -magnitude if sign else magnitude


class Tile:
    """One tile of the weight stream, with the fields of its tile command."""

    def __init__(self, job, rb, s):
        self.job = job
        self.rb, self.slice = rb, s
        self.rows = min(256, job.n - 256 * rb)
        self.k0 = 384 * s
        self.kw = min(384, job.k - self.k0)
        self.groups = ceil_div(self.kw, 4)
        self.packed = self.groups <= 32
        self.lrows = ceil_div(self.rows, 3) if self.packed else self.rows
        self.scale_groups = ceil_div(self.kw, 128)
        slices = ceil_div(job.k, 384)
        blocks = ceil_div(job.n, 256)
        self.rb_first = s == 0
        self.rb_last = s == slices - 1
        self.job_first = rb == 0 and s == 0
        self.job_last = rb == blocks - 1 and s == slices - 1
        if job.smode == SCALE_TENSOR:
            self.entries = 1 if self.job_first else 0
        elif job.smode == SCALE_ROW:
            self.entries = self.rows if self.rb_last else 0
        else:
            self.entries = self.rows * self.scale_groups
        self.mo_beats = ceil_div(self.entries, 64) if job.affine else 0
        self.mr_beats = ceil_div(self.rows, ROWS_PER_BEAT) if job.residuals else 0
        self.offsets = []  # signed offset entries of the offset sub-part
        self.residuals = []  # per row, four (index, value byte) pairs

    def command(self):
        job = self.job
        fields = {"SLOT": job.slot, "RB": self.rb, "ROWS": self.rows, "SLICE": self.slice,
                  "K0": self.k0, "KW": self.kw, "GROUPS": self.groups,
                  "PACKED": int(self.packed), "LROWS": self.lrows, "PACK": 0,
                  "SMODE": job.smode, "BATCH": job.batch, "RB_FIRST": int(self.rb_first),
                  "RB_LAST": int(self.rb_last), "JOB_FIRST": int(self.job_first),
                  "JOB_LAST": int(self.job_last), "MS_BEATS": ceil_div(self.entries, 32),
                  "MO_BEATS": self.mo_beats, "MR_BEATS": self.mr_beats, "WT_BEATS": 1}
        word = 0
        for name, value in fields.items():
            word |= value << TC[name]
        return word

    # STREAM BEATS
    def offset_beats(self, rng):
        """Entry i in byte i mod 64 of beat i // 64, padding bytes random."""
        beats = []
        for b in range(self.mo_beats):
            word = 0
            for i in range(64):
                index = 64 * b + i
                value = self.offsets[index] & 0xFF if index < self.entries else rng.getrandbits(8)
                word |= value << (8 * i)
            beats.append(word)
        return beats

    def residual_beats(self, rng):
        """Row r in beat r // 7, entry e at bit 68 * (r mod 7) + 17 * e."""
        beats = []
        for b in range(self.mr_beats):
            word = rng.getrandbits(512)  # padding rows and bits 511:476
            for m in range(ROWS_PER_BEAT):
                r = ROWS_PER_BEAT * b + m
                if r >= self.rows:
                    continue
                for e, (index, value) in enumerate(self.residuals[r]):
                    base = 68 * m + 17 * e
                    word &= ~(((1 << 17) - 1) << base)
                    word |= (index | (value << 9)) << base
            beats.append(word)
        return beats

    def chunk(self, token, c):
        """32 q values of elements k0 + 32c upward, zero at or past K."""
        q = self.job.q[token]
        word = 0
        for i in range(32):
            k = self.k0 + 32 * c + i
            if 32 * c + i < self.kw:
                word |= (q[k] & 0xFF) << (8 * i)
        return word

    # EXPECTED ENTRIES
    def offset(self, row, group):
        """Offset of (row, scale group of the slice) in units of 2^-6.

        It is taken from the spans of the interface specification.
        """
        job = self.job
        if not job.affine:
            return 0
        if job.smode == SCALE_TENSOR:
            return job.tensor_offset
        if job.smode == SCALE_ROW:
            return job.row_offsets[self.rb][row]
        return self.offsets[row * self.scale_groups + group]

    def residual_sum(self, token, row, lo, hi):
        """Sum of value * q over the row's nonempty entries with lo <= index < hi."""
        q = self.job.q[token]
        total = 0
        for index, value in self.residuals[row] if self.job.residuals else []:
            if value == 0x00:
                continue
            v = e4m3(value)
            if v is None or index >= 384:
                return None
            if lo <= index < hi and index < self.kw:
                total += v * q[self.k0 + index]
        return total

    def group_q(self, token, group):
        q = self.job.q[token]
        lo = 128 * group
        return sum(q[self.k0 + i] for i in range(lo, min(lo + 128, self.kw)))

    def expected(self, token):
        """Entries of one pass, lane row by lane row, or None where undefined."""
        job = self.job
        shift = FRAC - OFS_FRAC
        token_sum = sum(job.q[token])
        closes_row = self.rb_last and job.smode != SCALE_GROUP
        entries = []
        for m in range(self.lrows):
            values = [0, 0, 0]
            if not self.packed:
                r = m
                if job.smode == SCALE_GROUP:
                    for j in range(self.scale_groups):
                        res = self.residual_sum(token, r, 128 * j, 128 * j + 128)
                        if res is None:
                            values = None
                            break
                        off = self.offset(r, j) * self.group_q(token, j) << shift
                        values[j] = res + off
                else:
                    res = self.residual_sum(token, r, 0, 384)
                    if res is None:
                        values = None
                    else:
                        off = (self.offset(r, 0) * token_sum << shift) if closes_row else 0
                        values[0] = res + off
            else:
                for j in range(3):
                    r = 3 * m + j
                    if r >= self.rows:
                        continue
                    res = self.residual_sum(token, r, 0, 384)
                    if res is None:
                        values = None
                        break
                    if job.smode == SCALE_GROUP:
                        off = self.offset(r, 0) * self.group_q(token, 0) << shift
                    elif closes_row:
                        off = self.offset(r, 0) * token_sum << shift
                    else:
                        off = 0
                    values[j] = res + off
            entries.append(None if values is None else [wrap(v) for v in values])
        return entries


class Job:
    """Shape, flags, activations, offsets and residuals of one job."""

    def __init__(self, rng, slot, n, k, batch, smode, affine=True, residuals=True, q_mode="random",
                 offset_mode="random", residual_mix=None, bad_tile=None):
        self.slot, self.n, self.k, self.batch, self.smode = slot, n, k, batch, smode
        self.affine, self.residuals = affine, residuals
        self.q = [self.make_q(rng, q_mode) for _ in range(batch)]
        self.tiles = [Tile(self, rb, s) for rb in range(ceil_div(n, 256))
                      for s in range(ceil_div(k, 384))]
        mix = residual_mix or DEFAULT_MIX
        for t in self.tiles:
            t.offsets = [self.make_offset(rng, offset_mode) for _ in range(t.entries)]
            t.residuals = [self.make_row(rng, t, mix) for _ in range(t.rows)]
        if bad_tile is not None:
            t = self.tiles[bad_tile]
            t.residuals[0][0] = (rng.randint(384, 511), 0x38)
            t.residuals[-1][3] = (rng.randrange(t.kw), 0x7F)
        first = self.tiles[0]
        self.tensor_offset = first.offsets[0] if (smode == SCALE_TENSOR and affine) else 0
        self.row_offsets = {t.rb: t.offsets for t in self.tiles if t.rb_last}

    def make_q(self, rng, mode):
        if mode == "max":
            return [127] * self.k
        if mode == "min":
            return [-127] * self.k
        return [rng.randint(-127, 127) for _ in range(self.k)]

    @staticmethod
    def make_offset(rng, mode):
        if mode == "max":
            return 127
        if mode == "min":
            return -128
        return rng.randint(-128, 127)

    @staticmethod
    def make_row(rng, tile, mix):
        kinds, weights = zip(*mix.items())
        row = []
        for _ in range(4):
            kind = rng.choices(kinds, weights)[0]
            index = rng.randrange(tile.kw)
            if kind == "empty":
                entry = (rng.randrange(512), 0x00)
            elif kind == "tail" and tile.kw < 384:
                entry = (rng.randrange(tile.kw, 384), random_value(rng))
            elif kind == "dup" and row and row[-1][0] < 384:
                entry = (row[-1][0], random_value(rng))
            elif kind == "subnormal":
                entry = (index, (rng.getrandbits(1) << 7) | rng.randint(1, 7))
            elif kind == "max":
                entry = (index, rng.choice([0x7E, 0xFE]))
            elif kind == "negzero":
                entry = (index, 0x80)
            else:
                entry = (index, random_value(rng))
            row.append(entry)
        return row

    def job_info(self):
        flags = (int(self.affine) << FLAG_AFFINE) | (int(self.residuals) << FLAG_RESIDUALS)
        fields = {"BATCH": self.batch, "N": self.n, "K": self.k, "SMODE": self.smode,
                  "FLAGS": flags}
        word = 0
        for name, value in fields.items():
            word |= value << JI[name]
        return word

    def token_sums(self):
        return [sum(q) for q in self.q]

    def passes(self):
        return [(t, token) for t in self.tiles for token in range(self.batch)]
