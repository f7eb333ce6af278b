import numpy as np

BEAT_BYTES = 64

PACK_2BIT = 0
PACK_5TRIT = 1
PACK_3OF4 = 2
PACKINGS = (PACK_2BIT, PACK_5TRIT, PACK_3OF4)
PACKING_NAMES = {PACK_2BIT: "two-bit", PACK_5TRIT: "five-trit", PACK_3OF4: "three-of-four"}

GROUPS_PER_BEAT = {PACK_2BIT: 64, PACK_5TRIT: 80, PACK_3OF4: 96}

POW3 = np.array([1, 3, 9, 27, 81], dtype=np.int64)
WORD_CODES = 12


# THREE-OF-FOUR CODE TABLE

def three_of_four_trits(code):
    zero = code & 3
    trits = []
    sign_bit = 2
    for position in range(4):
        if position == zero:
            trits.append(0)
        else:
            trits.append(-1 if (code >> sign_bit) & 1 else 1)
            sign_bit += 1
    return trits


THREE_OF_FOUR_TABLE = np.array([three_of_four_trits(c) for c in range(32)], dtype=np.int8)


def three_of_four_code(trits):
    zeros = [j for j, t in enumerate(trits) if t == 0]
    assert len(zeros) == 1, "three-of-four group needs exactly one zero"
    code = zeros[0]
    sign_bit = 2
    for t in trits:
        if t != 0:
            if t < 0:
                code |= 1 << sign_bit
            sign_bit += 1
    return code


# code of each group pattern sum((t + 1) * 3^j), -1 where the group has no single zero
THREE_OF_FOUR_CODES = np.full(81, -1, dtype=np.int64)
for _code in range(32):
    THREE_OF_FOUR_CODES[int(((THREE_OF_FOUR_TABLE[_code].astype(np.int64) + 1) * [1, 3, 9, 27]).sum())] = \
        three_of_four_code(THREE_OF_FOUR_TABLE[_code])


# FIVE-TRIT BYTE TABLE

FIVE_TRIT_TABLE = np.zeros((256, 5), dtype=np.int8)
for _byte in range(243):
    _rest = _byte
    for _digit in range(5):
        FIVE_TRIT_TABLE[_byte, _digit] = _rest % 3 - 1
        _rest //= 3


def five_trit_byte(trits):
    return int(sum((int(t) + 1) * int(p) for t, p in zip(trits, POW3)))


# ENCODE

def encode_groups(groups, packing, rng=None, junk_padding=True):
    """Pack (n, 4) trits into whole beats, returned as bytes.

    Padding after the last group is random junk when junk_padding is set, so a
    decoder that checks it is caught. Bytes of five-trit packing that also hold
    a real trit get legal padding digits.
    """
    groups = np.asarray(groups, dtype=np.int8).reshape(-1, 4)
    count = groups.shape[0]
    per_beat = GROUPS_PER_BEAT[packing]
    beats = -(-count // per_beat)
    if rng is None:
        rng = np.random.default_rng(0)
    padded = np.zeros((beats * per_beat, 4), dtype=np.int8)
    padded[:count] = groups
    pad_count = beats * per_beat - count

    if packing == PACK_2BIT:
        if pad_count:
            padded[count:] = rng.integers(-1, 2, size=(pad_count, 4))
        codes = (padded.astype(np.int64) + 1)
        data = (codes[:, 0] | codes[:, 1] << 2 | codes[:, 2] << 4 | codes[:, 3] << 6).astype(np.uint8)
        if junk_padding and pad_count:
            data[count:] = rng.integers(0, 256, size=pad_count, dtype=np.uint8)
        return data.tobytes()

    if packing == PACK_5TRIT:
        if pad_count:
            padded[count:] = rng.integers(-1, 2, size=(pad_count, 4))
        trits = padded.reshape(beats, per_beat * 4)
        digits = trits.reshape(beats, BEAT_BYTES, 5).astype(np.int64) + 1
        data = (digits * POW3).sum(axis=2).astype(np.uint8)
        if junk_padding and pad_count:
            last_groups = count - (beats - 1) * per_beat
            first_free = -(-4 * last_groups // 5)
            data[beats - 1, first_free:] = rng.integers(0, 256, size=BEAT_BYTES - first_free, dtype=np.uint8)
        return data.tobytes()

    assert packing == PACK_3OF4
    codes = np.zeros(beats * per_beat, dtype=np.uint64)
    patterns = ((groups.astype(np.int64) + 1) * POW3[:4]).sum(axis=1)
    found = THREE_OF_FOUR_CODES[patterns]
    assert (found >= 0).all(), "three-of-four group needs exactly one zero"
    codes[:count] = found.astype(np.uint64)
    if pad_count:
        codes[count:] = rng.integers(0, 32, size=pad_count).astype(np.uint64)
    codes = codes.reshape(beats * 8, WORD_CODES)
    shifts = (np.arange(WORD_CODES, dtype=np.uint64) * np.uint64(5))
    words = np.bitwise_or.reduce(codes << shifts, axis=1)
    if junk_padding:
        words |= rng.integers(0, 16, size=words.shape[0]).astype(np.uint64) << np.uint64(60)
    return words.astype("<u8").tobytes()


# DECODE

class DecodedPart:
    """Trits of a weight part and the byte offset of its first illegal code."""

    def __init__(self, trits, first_illegal):
        self.trits = trits
        self.first_illegal = first_illegal


def decode_groups(data, packing, count):
    """Decode the first count groups of whole beats of packed weights."""
    data = np.frombuffer(bytes(data), dtype=np.uint8)
    per_beat = GROUPS_PER_BEAT[packing]
    beats = len(data) // BEAT_BYTES
    assert beats * per_beat >= count, "weight part too short for its groups"
    data = data.reshape(beats, BEAT_BYTES)

    if packing == PACK_2BIT:
        codes = np.stack([(data >> (2 * j)) & 3 for j in range(4)], axis=-1).reshape(-1, 4)[:count]
        trits = codes.astype(np.int8) - 1
        illegal = np.nonzero((codes == 3).any(axis=1))[0]
        # group p of a beat sits in byte p, so group order is byte order
        first = None if illegal.size == 0 else int(illegal[0] // per_beat * BEAT_BYTES + illegal[0] % per_beat)
        return DecodedPart(trits, first)

    if packing == PACK_5TRIT:
        trits = FIVE_TRIT_TABLE[data].reshape(beats, per_beat, 4).reshape(-1, 4)[:count]
        checked = np.zeros((beats, BEAT_BYTES), dtype=bool)
        checked[:-1] = True
        last_groups = count - (beats - 1) * per_beat
        checked[-1, : -(-4 * last_groups // 5)] = True
        illegal = np.nonzero(((data >= 243) & checked).reshape(-1))[0]
        first = None if illegal.size == 0 else int(illegal[0])
        return DecodedPart(trits, first)

    assert packing == PACK_3OF4
    words = data.view("<u8").reshape(-1).astype(np.uint64)
    shifts = np.arange(WORD_CODES, dtype=np.uint64) * np.uint64(5)
    codes = ((words[:, None] >> shifts) & np.uint64(31)).astype(np.int64).reshape(-1)[:count]
    return DecodedPart(THREE_OF_FOUR_TABLE[codes], None)


def random_groups(rng, count, packing):
    """Random legal groups of four trits for a packing."""
    if packing == PACK_3OF4:
        return THREE_OF_FOUR_TABLE[rng.integers(0, 32, size=count)]
    return rng.integers(-1, 2, size=(count, 4)).astype(np.int8)
