"""Reference of the table builder: tiles, lookup tables and slice chunks."""

ROW_BLOCK = 256
SLICE_K = 384
SLICE_GROUPS = 96
PACKED_GROUPS = 32
ENTRIES = 40
ENTRY_W = 10
CHUNK_BYTES = 32

# TILE COMMAND FIELDS
TC_SLOT = 0
TC_RB = 1
TC_ROWS = 9
TC_SLICE = 18
TC_K0 = 25
TC_KW = 40
TC_GROUPS = 49
TC_PACKED = 56
TC_LROWS = 57
TC_PACK = 66
TC_SMODE = 68
TC_BATCH = 70
TC_RB_FIRST = 74
TC_RB_LAST = 75
TC_JOB_FIRST = 76
TC_JOB_LAST = 77

# JOB RECORD FIELDS
JI_W = 309
JI_BATCH = 0
JI_N = 4
JI_K = 21
JI_PACK = 37
JI_SMODE = 39


def ceil_div(a, b):
    return -(-a // b)


def pattern(index):
    """Trits t0 to t3 of the pattern with v = 40 + index."""
    value = 40 + index
    trits = []
    for _ in range(4):
        trits.append(value % 3 - 1)
        value //= 3
    return trits


PATTERNS = [pattern(index) for index in range(1, ENTRIES + 1)]


def table_word(q):
    """Entries 1 to 40 of one group's table, packed as prs_tbl_tw_data."""
    word = 0
    for index, trits in enumerate(PATTERNS):
        entry = sum(t * value for t, value in zip(trits, q))
        word |= (entry & ((1 << ENTRY_W) - 1)) << (ENTRY_W * index)
    return word


class Tile:
    def __init__(self, job, rb, slice_index):
        self.job = job
        self.rb = rb
        self.slice = slice_index
        self.rows = min(ROW_BLOCK, job.n - ROW_BLOCK * rb)
        self.k0 = SLICE_K * slice_index
        self.kw = min(SLICE_K, job.k - self.k0)
        self.groups = ceil_div(self.kw, 4)
        self.packed = self.groups <= PACKED_GROUPS
        self.lrows = ceil_div(self.rows, 3) if self.packed else self.rows
        slices = ceil_div(job.k, SLICE_K)
        blocks = ceil_div(job.n, ROW_BLOCK)
        self.rb_first = slice_index == 0
        self.rb_last = slice_index == slices - 1
        self.job_first = rb == 0 and slice_index == 0
        self.job_last = rb == blocks - 1 and self.rb_last

    def command(self, slot):
        fields = [
            (TC_SLOT, slot), (TC_RB, self.rb), (TC_ROWS, self.rows), (TC_SLICE, self.slice),
            (TC_K0, self.k0), (TC_KW, self.kw), (TC_GROUPS, self.groups), (TC_PACKED, self.packed),
            (TC_LROWS, self.lrows), (TC_PACK, self.job.packing), (TC_SMODE, self.job.smode),
            (TC_BATCH, self.job.batch), (TC_RB_FIRST, self.rb_first), (TC_RB_LAST, self.rb_last),
            (TC_JOB_FIRST, self.job_first), (TC_JOB_LAST, self.job_last),
        ]
        word = 0
        for position, value in fields:
            word |= int(value) << position
        return word

    def q_at(self, token, k):
        return self.job.q[token][k] if k < self.job.k else 0

    def group_q(self, token, group):
        base = self.k0 + 4 * group
        return [self.q_at(token, base + j) for j in range(4)]

    def lane_group(self, position):
        """Group of the slice held by lane position 0 to 95 of a table."""
        return position % PACKED_GROUPS if self.packed else position

    def table(self, token, quarter, lanes):
        """Expected prs_tbl_tw_data of every lane of one pass."""
        return [table_word(self.group_q(token, self.lane_group(lanes * quarter + lane)))
                for lane in range(lanes)]

    def chunk(self, token, index):
        base = self.k0 + CHUNK_BYTES * index
        return sum((self.q_at(token, base + byte) & 0xFF) << (8 * byte) for byte in range(CHUNK_BYTES))

    def chunks_needed(self):
        return set(range(ceil_div(self.kw, CHUNK_BYTES)))


class Job:
    def __init__(self, k, batch, n, q, packing=0, smode=0):
        self.k = k
        self.batch = batch
        self.n = n
        self.q = q
        self.packing = packing
        self.smode = smode
        self.tiles = [Tile(self, rb, s) for rb in range(ceil_div(n, ROW_BLOCK))
                      for s in range(ceil_div(k, SLICE_K))]

    def record(self):
        return ((self.batch << JI_BATCH) | (self.n << JI_N) | (self.k << JI_K)
                | (self.packing << JI_PACK) | (self.smode << JI_SMODE))

    def token_bytes(self, token):
        return bytes(value & 0xFF for value in self.q[token])
