import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from env import now_cycle
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st
from test_top import (RING_BASE, RING_SLOTS, abort_then_resume, expect_codes, first_cycle, full_job,
                      resume_and_check, second_pass_gap, start)
from wport import Hold


def image_tiles(image):
    """Tiles of a job's stream, with the offset and residual parts its FLAGS select."""
    d = image.desc
    affine = bool(d.flags & jb.FLAG_AFFINE)
    residuals = bool(d.flags & jb.FLAG_RESIDUALS)
    return st.tile_layout(d.n, d.k, d.packing, d.scale, affine, residuals)


def stream_byte(image, tile_index, group):
    """Stream offset of the byte holding group `group` of a tile's weight part, for the two byte packings."""
    d = image.desc
    tile = image_tiles(image)[tile_index]
    per_beat = pk.GROUPS_PER_BEAT[d.packing]
    beat, position = divmod(group, per_beat)
    if d.packing == pk.PACK_2BIT:
        return (tile.weight_start + beat) * 64 + position
    assert d.packing == pk.PACK_5TRIT
    return (tile.weight_start + beat) * 64 + 4 * position // 5


def poison(image, offset, value):
    stream = bytearray(image.stream)
    stream[offset] = value
    image.stream = bytes(stream)


def set_scale(image, tile_index, entry, bits):
    tile = image_tiles(image)[tile_index]
    assert entry < tile.entries, f"tile {tile_index} has {tile.entries} scale entries"
    offset = tile.scale_start * 64 + 2 * entry
    stream = bytearray(image.stream)
    stream[offset:offset + 2] = bits.to_bytes(2, "little")
    image.stream = bytes(stream)
    return offset


# OUTPUTS PAST AN ERROR

def forbidden_outputs(tb, image, first_row=0):
    """Output beats of rows first_row on, with the bytes the data-port RAM holds there now."""
    d = image.desc
    spans = []
    for t in range(d.batch):
        base = d.y_addr + t * d.y_stride
        low, high = base + 2 * first_row, base + jb.round_up(2 * d.n, 64)
        spans.append((low, high, bytes(tb.mem.read(low, high - low))))
    return spans


def error_row(image, address):
    """First row of the row block whose tile holds a weight beat."""
    d = image.desc
    beat = (address - d.w_addr) // 64
    tile = next(t for t in image_tiles(image) if t.start <= beat < t.end)
    return tile.row0


def check_nothing_written(tb, spans, events):
    """No output burst since monitor event events covers a forbidden beat, and no forbidden byte changed."""
    bursts = [(edge, address, length) for edge, kind, rid, address, length in tb.monitor.events[events:]
              if kind == "AW" and rid == 1 and
              any(address < high and address + 64 * (length + 1) > low for low, high, _ in spans)]
    assert not bursts, "output bursts (edge, AWADDR, AWLEN) over rows past the error: " + \
        ", ".join(f"({edge}, {address:#x}, {length})" for edge, address, length in bursts[:4])
    changed = []
    for low, high, before in spans:
        now = bytes(tb.mem.read(low, high - low))
        changed += [low + i for i in range(high - low) if now[i] != before[i]]
    assert not changed, f"{len(changed)} output bytes past the error changed, first at {changed[0]:#x}"


# DESCRIPTOR FIELDS

def field_cases(build_r=0):
    """(name, edit, code, offset) for every descriptor check, in check order.

    AFFINE and RESIDUALS are legal in build R, so there FLAGS bits 5 and 6
    take their places in the list.
    """
    def batch_k(batch, k):
        def edit(d):
            d.batch, d.k = batch, k
            d.x_stride = jb.round_up(2 * k, 64)
            d.y_stride = jb.round_up(2 * d.n, 64)
        return edit

    def set_field(name, value):
        return lambda d: setattr(d, name, value)

    def single_token(name, value):
        def edit(d):
            d.batch = 1
            setattr(d, name, value)
        return edit

    def add_field(name, value):
        return lambda d: setattr(d, name, getattr(d, name) + value)

    top = 1 << 40
    return [
        ("batch 0", set_field("batch", 0), jb.ERR_BATCH, 0x00),
        ("batch 9", set_field("batch", 9), jb.ERR_BATCH, 0x00),
        ("batch 0x11", set_field("batch", 0x11), jb.ERR_BATCH, 0x00),
        ("packing 3", set_field("packing", 3), jb.ERR_PACKING, 0x01),
        ("packing 255", set_field("packing", 255), jb.ERR_PACKING, 0x01),
        ("scale 3", set_field("scale", 3), jb.ERR_SCALE, 0x02),
        ("flags bit 4", add_field("flags", 0x10), jb.ERR_FLAGS, 0x03),
        ("flags bit 7", add_field("flags", 0x80), jb.ERR_FLAGS, 0x03),
        ("flags bit 5", add_field("flags", 0x20), jb.ERR_FLAGS, 0x03) if build_r else
        ("AFFINE in build D", add_field("flags", jb.FLAG_AFFINE), jb.ERR_FLAGS, 0x03),
        ("flags bit 6", add_field("flags", 0x40), jb.ERR_FLAGS, 0x03) if build_r else
        ("RESIDUALS in build D", add_field("flags", jb.FLAG_RESIDUALS), jb.ERR_FLAGS, 0x03),
        ("N 0", set_field("n", 0), jb.ERR_N, 0x04),
        ("N 65,537", set_field("n", 65537), jb.ERR_N, 0x04),
        ("N 0x8000_0001", set_field("n", 0x8000_0001), jb.ERR_N, 0x04),
        ("K 127", set_field("k", 127), jb.ERR_K, 0x08),
        ("K 32,769", set_field("k", 32769), jb.ERR_K, 0x08),
        ("K 0x0001_0080", set_field("k", 0x0001_0080), jb.ERR_K, 0x08),
        ("B * K 65,540", batch_k(4, 16385), jb.ERR_BK, 0x08),
        ("W_ADDR unaligned", add_field("w_addr", 32), jb.ERR_W_ADDR, 0x10),
        ("W_ADDR at 2^40", set_field("w_addr", top), jb.ERR_W_ADDR, 0x10),
        ("W_LEN 0", set_field("w_len", 0), jb.ERR_W_LEN, 0x18),
        ("W_LEN not beats", add_field("w_len", 2), jb.ERR_W_LEN, 0x18),
        ("reserved 0x1C bit 31", set_field("reserved0", 1 << 31), jb.ERR_RESERVED, 0x1C),
        ("reserved 0x1C bit 0", set_field("reserved0", 1), jb.ERR_RESERVED, 0x1C),
        ("X_ADDR unaligned", add_field("x_addr", 2), jb.ERR_X_ADDR, 0x20),
        ("X_ADDR past 2^40", set_field("x_addr", top + 64), jb.ERR_X_ADDR, 0x20),
        ("X_STRIDE not beats", add_field("x_stride", 16), jb.ERR_X_STRIDE, 0x28),
        ("X_STRIDE below 2K", add_field("x_stride", -64), jb.ERR_X_STRIDE, 0x28),
        ("X_STRIDE 16 at batch 1", single_token("x_stride", 16), jb.ERR_X_STRIDE, 0x28),
        ("Y_STRIDE not beats", add_field("y_stride", 4), jb.ERR_Y_STRIDE, 0x2C),
        ("Y_STRIDE below 2N", add_field("y_stride", -64), jb.ERR_Y_STRIDE, 0x2C),
        ("Y_STRIDE 4 at batch 1", single_token("y_stride", 4), jb.ERR_Y_STRIDE, 0x2C),
        ("Y_ADDR unaligned", add_field("y_addr", 62), jb.ERR_Y_ADDR, 0x30),
        ("Y_ADDR past 2^40", set_field("y_addr", top << 3), jb.ERR_Y_ADDR, 0x30),
        ("reserved 0x38 bit 63", set_field("reserved1", 1 << 63), jb.ERR_RESERVED, 0x38),
        ("reserved 0x38 bit 0", set_field("reserved1", 1), jb.ERR_RESERVED, 0x38),
        ("reserved 0x38 bit 32", set_field("reserved1", 1 << 32), jb.ERR_RESERVED, 0x38),
    ]


def field_job(tb):
    """Batch 2 with strides at their minimum, so one beat less fails the stride checks."""
    return tb.factory.make(40, 300, batch=2)


async def descriptor_fields(tb, part, every_full=False):
    """Every third descriptor check from part on, each followed by a job that must then run.

    The job after the last of them, or after each with every_full, fills the
    scratchpad. Then two descriptors with two bad fields each, where the field
    checked first must be reported.
    """
    cases = field_cases(tb.config.build_r)
    chosen = list(range(part, len(cases), 3))
    for index in chosen:
        name, edit, code, offset = cases[index]
        bad = field_job(tb)
        edit(bad.desc)
        tb.log.info("descriptor with %s", name)
        full = every_full or index == chosen[-1]
        after = None if full else [tb.factory.make(8, 256, pk.PACKINGS[index % 3], st.SCALE_MODES[index % 3])]
        await abort_then_resume(tb, [bad], code, offset, index, after)

    rng = tb.rng
    pairs = 0
    while pairs < 2:
        first, second = sorted(int(i) for i in rng.choice(len(cases), size=2, replace=False))
        if cases[first][2] == cases[second][2]:
            continue
        bad = field_job(tb)
        cases[second][1](bad.desc)
        cases[first][1](bad.desc)
        tb.log.info("descriptor with %s and %s", cases[first][0], cases[second][0])
        await abort_then_resume(tb, [bad], cases[first][2], cases[first][3], pairs,
                                None if every_full else [tb.factory.make(8, 256)])
        pairs += 1


@cocotb.test()
async def test_error_fields_a(dut):
    """A third of the descriptor checks, then two descriptors with two bad fields, each followed by a full-scratchpad job."""
    await descriptor_fields(await start(dut, 101), 0, every_full=True)


@cocotb.test()
async def test_error_fields_b(dut):
    """The second third of the descriptor checks, then two descriptors with two bad fields, each followed by a full-scratchpad job."""
    await descriptor_fields(await start(dut, 102), 1, every_full=True)


@cocotb.test()
async def test_error_fields_c(dut):
    """The last third of the descriptor checks, then two descriptors with two bad fields, each followed by a full-scratchpad job."""
    await descriptor_fields(await start(dut, 103), 2, every_full=True)


@cocotb.test()
async def test_fields_at_limits_accepted(dut):
    """Fields at the edge of their legal range: batch 1 with zero strides, regions just below 2^40."""
    tb = await start(dut, 104)
    zero_strides = tb.factory.make(30, 300)
    zero_strides.desc.x_stride = zero_strides.desc.y_stride = 0
    tight = tb.factory.make(33, 200, batch=3)
    top = tb.factory.make(20, 256, pk.PACK_3OF4, st.SCALE_GROUP_MODE, batch=2)
    top.desc.flags = jb.FLAG_IRQ | jb.FLAG_FENCE
    top.desc.x_addr = (1 << 40) - 0x4000
    top.desc.y_addr = (1 << 40) - 0x2000
    top.desc.w_addr = (1 << 40) - 0x10000
    top.output_span = (top.desc.y_addr, 2 * top.desc.y_stride)
    outcomes = await tb.run_jobs([zero_strides, tight, top])
    expect_codes(outcomes, [0, 0, 0])


# AXI ERROR RESPONSES

async def response_errors(dut, seed, decerr):
    tb = await start(dut, seed)
    kind = "DECERR" if decerr else "SLVERR"

    # descriptor read
    before = tb.factory.make(20, 300)
    image = tb.factory.make(20, 300)
    slot = tb.model.slot_address((tb.model.head + 1) % tb.model.slots)
    tb.add_fault("d_read", slot, decerr)
    await abort_then_resume(tb, [before, image], jb.ERR_DESC_READ, slot, 0)
    tb.log.info("%s on a descriptor read handled", kind)

    # activation read, token 2 of 3
    image = tb.factory.make(30, 700, batch=3)
    beat = image.desc.x_addr + 2 * image.desc.x_stride + 64 * 7
    tb.add_fault("d_read", beat, decerr)
    await abort_then_resume(tb, [image], jb.ERR_X_READ, beat, 1)

    # weight beat in row block 1 of 2
    image = tb.factory.make(400, 900, pk.PACK_5TRIT)
    d = image.desc
    tile = st.tile_layout(d.n, d.k, d.packing, d.scale)[4]
    beat = d.w_addr + 64 * (tile.weight_start + 5)
    tb.add_fault("w_read", beat, decerr)
    failed = await abort_then_resume(tb, [image], jb.ERR_W_READ, beat, 2)
    assert [b.block for b in failed.blocks] == [0], "row block 0 must be written before the weight error"
    assert tb.wport.error_beats and tb.wport.error_beats[-1][0] == beat, "the faulted weight beat was never sent"

    # output write in row block 1 of 3
    image = tb.factory.make(700, 400, batch=2)
    tb.add_fault("write", image.desc.y_addr + image.desc.y_stride + 512 + 192, decerr)
    failed = await abort_then_resume(tb, [image], jb.ERR_Y_WRITE, None, 3)
    assert [b.block for b in failed.blocks] == [0]

    # completion record write
    image = tb.factory.make(50, 500)
    slot = tb.model.slot_address(tb.model.head)
    tb.add_fault("write", slot, decerr)
    await abort_then_resume(tb, [image], jb.ERR_REC_WRITE, slot, 4)

    hits = {access for access, _ in tb.injector.hits}
    assert hits == {"read", "write"}, f"data port faults hit: {hits}"
    want = 3 if decerr else 2
    responses = [(channel, resp) for _, channel, _, resp in tb.monitor.error_responses]
    assert {channel for channel, _ in responses} == {"R", "B"}, f"error responses on m_axi_d: {responses}"
    assert all(resp == want for _, resp in responses), f"error responses on m_axi_d: {responses}"


@cocotb.test()
async def test_error_slverr_each_access(dut):
    """SLVERR on a descriptor read, an activation read, a weight beat, an output write and a record write."""
    await response_errors(dut, 111, decerr=False)


@cocotb.test()
async def test_error_decerr_each_access(dut):
    """DECERR on a descriptor read, an activation read, a weight beat, an output write and a record write."""
    await response_errors(dut, 112, decerr=True)


# WEIGHT ERRORS WITH BURSTS IN FLIGHT

def aligned_inside(image, beat):
    """The first 1 KiB boundary at or after a stream beat. A burst covering it must start there."""
    address = image.desc.w_addr + 64 * beat
    return jb.round_up(address, 1024)


def check_in_flight(tb, hold, address):
    assert hold.first is not None, f"no weight burst started at {address:#x}"
    assert not hold.expired, \
        f"at most {hold.peak} weight bursts in flight while the hold waited for {hold.in_flight}"
    hits = [entry for entry in tb.wport.error_bursts if entry[0] == address]
    assert hits, f"the faulted beat {address:#x} was never sent"
    _, number, _, in_flight = hits[0]
    others = [b for b in in_flight if b[0] != number]
    assert len(others) >= 15, f"{len(others)} other bursts in flight when the faulted beat returned"
    return others


@cocotb.test()
async def test_error_weight_sixteen_in_flight(dut):
    """SLVERR on the first beat of a burst returned while 15 other bursts are in flight.

    R beats are held from that burst's AR until 16 bursts are outstanding, and
    then its first beat goes out before any other.
    """
    tb = await start(dut, 113)
    image = tb.factory.make(700, 1500)
    d = image.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    address = aligned_inside(image, tiles[6].weight_start)
    tb.wport.hold = hold = Hold(address)
    tb.add_fault("w_read", address)
    failed = await abort_then_resume(tb, [image], jb.ERR_W_READ, address, 0)
    others = check_in_flight(tb, hold, address)
    tb.log.info("fault at stream beat %d, row blocks written %s, %d other bursts in flight",
                (address - d.w_addr) // 64, [b.block for b in failed.blocks], len(others))
    tb.wport.hold = None


@cocotb.test()
async def test_error_weight_next_job_in_flight(dut):
    """SLVERR on the first burst of job j + 1 while job j still streams, with 15 other bursts in flight.

    Three bursts of job j are held with it, so they are still in flight when
    the faulted beat returns. Job j must complete normally.
    """
    tb = await start(dut, 114)
    current = tb.factory.make(600, 1200, pk.PACK_3OF4, st.SCALE_GROUP_MODE)
    following = tb.factory.make(300, 800)
    following.desc.w_addr = jb.round_up(following.desc.w_addr, 1024)
    address = following.desc.w_addr
    tb.wport.hold = hold = Hold(address, older=3)
    tb.add_fault("w_read", address)
    await abort_then_resume(tb, [current, following], jb.ERR_W_READ, address, 1)
    others = check_in_flight(tb, hold, address)
    low, high = current.desc.w_addr, current.desc.w_addr + current.desc.w_len
    of_current = [b for b in others if low <= b[1] < high]
    assert of_current, "no burst of job j was in flight when the faulted beat returned"
    tb.log.info("%d other bursts in flight, %d of them job j's", len(others), len(of_current))
    tb.wport.hold = None


# STREAM CONTENT

@cocotb.test()
async def test_error_activation_nonfinite(dut):
    """-Inf, +Inf and a negative NaN activation in the last token, each followed by a full-scratchpad job."""
    tb = await start(dut, 115)
    for index, (bits, batch) in enumerate(((0xFF80, 1), (0x7F80, 3), (0xFFC1, 2))):
        image = tb.factory.make(30, 600, batch=batch)
        t, k = batch - 1, 599 - 37 * index
        image.tokens[t][k] = bits
        location = image.desc.x_addr + t * image.desc.x_stride + 2 * k
        await abort_then_resume(tb, [image], jb.ERR_X_NONFINITE, location, index)


@cocotb.test()
async def test_error_scale_nonfinite(dut):
    """A NaN per-row scale, an -Inf tensor scale and an +Inf group scale, each followed by a full-scratchpad job."""
    tb = await start(dut, 118)
    # per row: last row of row block 1, per tensor: the only entry, per group: tile (1, 0)
    scale_cases = ((st.SCALE_ROW, 3, 300 - 256 - 1, 0x7FC1), (st.SCALE_TENSOR, 0, 0, 0xFF80),
                   (st.SCALE_GROUP_MODE, 2, 5, 0x7F80))
    for index, (scale_mode, tile_index, entry, bits) in enumerate(scale_cases):
        image = tb.factory.make(300, 500, pk.PACKINGS[index], scale_mode)
        offset = set_scale(image, tile_index, entry, bits)
        failed = await abort_then_resume(tb, [image], jb.ERR_W_SCALE, image.desc.w_addr + offset, index)
        written = [b.block for b in failed.blocks]
        assert written == ([0] if tile_index else []), f"row blocks written before the scale error: {written}"


@cocotb.test()
async def test_error_code_and_length(dut):
    """An illegal five-trit byte, a stream one beat short and one beat long, each followed by a full-scratchpad job."""
    tb = await start(dut, 119)
    image = tb.factory.make(100, 1000, pk.PACK_5TRIT)
    last = st.tile_layout(100, 1000, pk.PACK_5TRIT, st.SCALE_ROW)[2]
    offset = stream_byte(image, 2, 99 * last.groups + 3)
    poison(image, offset, 243)
    await abort_then_resume(tb, [image], jb.ERR_W_CODE, image.desc.w_addr + offset, 2)

    short = tb.factory.make(300, 700, pk.PACK_3OF4, w_len_delta=-1)
    await abort_then_resume(tb, [short], jb.ERR_W_SHORT, short.desc.w_addr + short.desc.w_len, 0)
    long = tb.factory.make(300, 700, pk.PACK_2BIT, st.SCALE_GROUP_MODE, w_len_delta=1)
    failed = await abort_then_resume(tb, [long], jb.ERR_W_LONG, long.desc.w_addr + len(long.stream), 1)
    assert [b.block for b in failed.blocks] == [0], "a long stream must leave its last row block unwritten"


def check_cut_outputs(tb, image, outcome, rows, mark):
    """Outputs of the first rows are written and answered OKAY before the record, and no later row is written.

    The bursts are those on the data port since write burst mark.
    """
    d = image.desc
    bursts = [b for b in tb.monitor.write_bursts[mark:] if b.rid == 1]
    records = [b for b in tb.monitor.write_bursts[mark:] if b.rid == 0 and b.address == outcome.slot_addr]
    assert records and records[0].w_edge is not None, f"no record written at {outcome.slot_addr:#x}"
    issued = min(records[0].edge, records[0].w_edge)
    first = tb.monitor.write_bursts[mark]
    for t in range(d.batch):
        base = d.y_addr + t * d.y_stride
        low, high = base + 2 * rows, base + jb.round_up(2 * d.n, 64)
        mine = [b for b in bursts if b.address < base + 2 * rows and b.address + 64 * (b.length + 1) > base]
        past = [(b.edge, hex(b.address), b.length) for b in bursts
                if b.address < high and b.address + 64 * (b.length + 1) > low]
        assert not past, f"token {t}: output bursts (edge, AWADDR, AWLEN) over rows {rows} on: {past[:4]}"
        sent = {b.address + 64 * i for b in mine for i in range(b.length + 1)}
        missing = [beat for beat in range(base, base + 2 * rows, 64) if beat not in sent]
        assert not missing, f"token {t}: {len(missing)} of {st.ceil_div(2 * rows, 64)} output beats of rows 0 to " \
            f"{rows - 1} never written, first {missing[0]:#x}; the first write after the doorbell was " \
            f"{first.address:#x} (ID {first.rid}) at edge {first.edge}, the record at edge {issued}"
        late = [(b.edge, hex(b.address), b.b_edge, b.bresp) for b in mine
                if b.b_edge is None or b.b_edge >= issued or b.bresp != 0]
        assert not late, f"token {t}: output bursts (edge, AWADDR, B edge, BRESP) not answered OKAY before the " \
            f"record at edge {issued}: {late[:4]}"


async def run_short_stream(tb, index, image, written, rows):
    """Run a short-stream job and a full-scratchpad job behind it, then resume.

    The 0x22 record must name W_ADDR + W_LEN, and exactly the given row blocks
    (rows outputs) must be written and answered before it.
    """
    d = image.desc
    after = [full_job(tb, index)]
    mark = len(tb.monitor.write_bursts)
    outcomes = await tb.run_jobs([image] + after, check=False)
    expect_codes(outcomes, [jb.ERR_W_SHORT])
    failed = outcomes[0]
    assert failed.location == d.w_addr + d.w_len, \
        f"case {index}: model location {failed.location:#x}, want W_ADDR + W_LEN {d.w_addr + d.w_len:#x}"
    assert [b.block for b in failed.blocks] == written, \
        f"case {index}: model writes row blocks {[b.block for b in failed.blocks]}, want {written}"
    check_cut_outputs(tb, image, failed, rows, mark)
    await tb.check(outcomes, [image] + after)

    tb.clear_faults()
    outcomes = await resume_and_check(tb, after)
    expect_codes(outcomes, [0])
    await tb.clear_irq()


@cocotb.test()
async def test_error_short_at_block_end(dut):
    """Streams that end exactly at a tile's end, each followed by a full-scratchpad job.

    The short stream is found at its first missing beat, so a row block whose
    tiles the stream holds whole is written and acknowledged before the 0x22
    record. The cuts fall after row block 0 of a one-slice job (385 of 451
    beats), after the first of three tiles of row block 0, and after the
    last tile of row block 0 of a three-slice job.
    """
    tb = await start(dut, 120)
    # (N, K, packing, scale mode, tiles the stream holds, row blocks written)
    cases = ((300, 384, pk.PACK_2BIT, st.SCALE_TENSOR, 1, [0]),
             (300, 1000, pk.PACK_5TRIT, st.SCALE_ROW, 1, []),
             (300, 1000, pk.PACK_3OF4, st.SCALE_GROUP_MODE, 3, [0]))
    for index, (n, k, packing, scale_mode, held, written) in enumerate(cases):
        tiles = st.tile_layout(n, k, packing, scale_mode)
        if index == 0:
            assert [(t.start, t.end) for t in tiles] == [(0, 385), (385, 451)], "layout of the one-slice job"
        image = tb.factory.make(n, k, packing, scale_mode, w_len_delta=tiles[held - 1].end - tiles[-1].end)
        d = image.desc
        assert d.w_len == 64 * tiles[held - 1].end

        await run_short_stream(tb, index, image, written, 256 * len(written))


# SHORT STREAMS CUT AT EVERY KIND OF BOUNDARY

# (packing, scale mode, batch, row blocks, slices, cut)
CUT_SWEEP = (
    (pk.PACK_2BIT, st.SCALE_TENSOR, 1, 2, 1, "block end"),
    (pk.PACK_5TRIT, st.SCALE_ROW, 3, 2, 2, "block end"),
    (pk.PACK_3OF4, st.SCALE_GROUP_MODE, 2, 3, 3, "block end"),
    (pk.PACK_2BIT, st.SCALE_ROW, 1, 1, 3, "tile end"),
    (pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 4, 2, 2, "tile end"),
    (pk.PACK_3OF4, st.SCALE_TENSOR, 1, 2, 2, "tile end"),
    (pk.PACK_2BIT, st.SCALE_GROUP_MODE, 2, 2, 1, "scale beat"),
    (pk.PACK_5TRIT, st.SCALE_TENSOR, 1, 1, 2, "scale beat"),
    (pk.PACK_3OF4, st.SCALE_ROW, 5, 2, 2, "scale beat"),
    (pk.PACK_2BIT, st.SCALE_TENSOR, 3, 2, 1, "weight beat"),
    (pk.PACK_3OF4, st.SCALE_ROW, 1, 1, 3, "weight beat"),
    (pk.PACK_5TRIT, st.SCALE_ROW, 2, 2, 2, "weight beat"),
    (pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 1, 1, 1, "weights start"),
    (pk.PACK_2BIT, st.SCALE_ROW, 8, 2, 1, "weights start"),
    (pk.PACK_3OF4, st.SCALE_GROUP_MODE, 8, 1, 2, "weights start"),
    (pk.PACK_3OF4, st.SCALE_TENSOR, 2, 2, 1, "last tile"),
    (pk.PACK_5TRIT, st.SCALE_ROW, 1, 3, 2, "last tile"),
    (pk.PACK_2BIT, st.SCALE_GROUP_MODE, 3, 2, 2, "last tile"),
)
CUT_FLAGS_R = (jb.FLAG_AFFINE | jb.FLAG_RESIDUALS, jb.FLAG_AFFINE, jb.FLAG_RESIDUALS, 0)


def cut_places(tiles, kind):
    """Stream lengths in beats that end the stream at a boundary of the given kind."""
    last = tiles[-1]
    if kind == "block end":
        return [t.end for t in tiles if t.last_slice and t.block < last.block]
    if kind == "tile end":
        return [t.end for t in tiles if not t.last_slice]
    if kind == "scale beat":
        return [t.start + 1 for t in tiles if t.scale_beats]
    if kind == "weight beat":
        return [t.start + 1 for t in tiles if t.weight_start == t.start and t.weight_beats > 1]
    if kind == "weights start":
        return [t.weight_start for t in tiles if t.weight_start > t.start]
    assert kind == "last tile"
    return list(range(last.start + 1, last.end)) if last.block else []


def beat_part(tiles, beat):
    """Part of the layout a stream beat falls in, as (part, block, slice)."""
    tile = next(t for t in tiles if t.start <= beat < t.end)
    for name, end in (("scale", tile.offset_start), ("offset", tile.residual_start),
                      ("residual", tile.weight_start), ("weight", tile.end)):
        if beat < end:
            return name, tile.block, tile.slice


def draw_cut_job(rng, packing, scale_mode, blocks, slices, kind, affine, residuals):
    """N, K, tiles and stream length in beats of a job with a cut of the given kind.

    Some small shapes have no such place (a weight part of one beat), so the
    shape is drawn again.
    """
    for _ in range(20):
        n = st.TILE_ROWS * (blocks - 1) + int(rng.integers(1, st.TILE_ROWS + 1))
        k = int(rng.integers(max(128, st.SLICE_K * (slices - 1) + 1), st.SLICE_K * slices + 1))
        tiles = st.tile_layout(n, k, packing, scale_mode, affine, residuals)
        places = cut_places(tiles, kind)
        if places:
            return n, k, tiles, int(places[int(rng.integers(0, len(places)))])
    raise AssertionError(f"no {kind} cut in 20 shapes of {blocks} row blocks and {slices} slices")


@cocotb.test()
async def test_error_short_cut_sweep(dut):
    """Short streams cut at every kind of boundary, each followed by a full-scratchpad job.

    Every packing meets every scale mode, at batch 1 and above, with one and
    several slices per row block. The cuts fall at a row block's end, at a
    tile's end inside a row block, one beat into a tile that starts with
    scales or with weights, after a tile's metadata, and inside the last
    tile of a job of two or three row blocks. Build R adds offsets and
    residuals to most jobs. The 0x22 record names W_ADDR + W_LEN, and exactly
    the row blocks the stream holds whole are written and answered first.
    """
    tb = await start(dut, 125)
    # Shapes and cuts come from their own generator, because the weight port
    # draws its stalls from the testbench's, which would tie them to the timing.
    shapes = np.random.default_rng(125)
    for index, (packing, scale_mode, batch, blocks, slices, kind) in enumerate(CUT_SWEEP):
        flags = jb.FLAG_IRQ
        if tb.config.build_r:
            flags |= CUT_FLAGS_R[index % len(CUT_FLAGS_R)]
            # a residual part would put metadata ahead of every weight part
            if kind == "weight beat":
                flags &= ~jb.FLAG_RESIDUALS
        affine, residuals = bool(flags & jb.FLAG_AFFINE), bool(flags & jb.FLAG_RESIDUALS)
        n, k, tiles, cut = draw_cut_job(shapes, packing, scale_mode, blocks, slices, kind, affine, residuals)
        image = tb.factory.make(n, k, packing, scale_mode, batch=batch, flags=flags,
                                w_len_delta=cut - tiles[-1].end)
        d = image.desc
        assert d.w_len == 64 * cut
        written = [b for b in range(blocks) if max(t.end for t in tiles if t.block == b) <= cut]
        rows = sum(t.rows for t in tiles if t.block in written and t.slice == 0)
        part, block, slice_index = beat_part(tiles, cut)
        tb.log.info("case %d: %s cut, N %d, K %d, %s, per %s, batch %d, flags %#x, %d of %d beats, first missing "
                    "beat in the %s part of tile (%d, %d), row blocks written %s", index, kind, n, k,
                    pk.PACKING_NAMES[packing], st.SCALE_NAMES[scale_mode], batch, flags, cut, tiles[-1].end,
                    part, block, slice_index, written)

        await run_short_stream(tb, index, image, written, rows)


# ABORT WITH FULL BUFFERS

def fail_second_read(tb, beat):
    """Answer SLVERR on the second read of one activation beat, so only the quantize pass sees it.

    The model is given the fault as usual. Its code and location are those of
    an error on the first read, because both name the beat. Returns the edges
    of the reads of the beat and a function that undoes the change.
    """
    injector, read_if = tb.injector, tb.ram.read_if
    ram_faults = jb.Faults()
    injector.faults = ram_faults
    plain_read = read_if._read
    reads = []

    async def read(address, length):
        if address == beat:
            reads.append(now_cycle())
            if len(reads) == 2:
                ram_faults.d_read.add(beat)
        return await plain_read(address, length)

    def restore():
        read_if._read = plain_read
        injector.faults = tb.faults

    read_if._read = read
    tb.faults.d_read.add(beat)
    return reads, restore


async def error_response_state(tb):
    """Edge of the first error response on an activation read, with the weight port as it was then."""
    dut = tb.dut

    def error_beat():
        return (int(dut.m_axi_d_rvalid.value) and int(dut.m_axi_d_rready.value) and
                int(dut.m_axi_d_rid.value) == 1 and int(dut.m_axi_d_rresp.value) != 0)

    edge = await first_cycle(dut, error_beat, 200000)
    return edge, len(tb.wport.bursts), tb.wport.outstanding(), tb.wport.last_beat_edge


WEIGHT_QUIET = 400   # cycles the weight port must stand still before the fault
QUANTIZE_SLOWER = 1.5


@cocotb.test()
async def test_error_abort_full_buffers(dut):
    """An activation read error in the quantize pass while the weight decoder and the activation beat buffer are full.

    The jobs fill the scratchpad (B * K = 65,536), so the weights of the first
    tiles wait in the weight fetch and the decoder for token tables, and the
    second pass of a token of 512 or 1,024 beats fills the activation unit.
    Beat 320 of a token's quantize pass answers SLVERR, and a full-scratchpad
    job must run after RESUME.

    Every reader of the block reserves room before it sends a request, so a
    full buffer shows at the ports as a request held back. The case counts
    only if, at both widths, the ports show both:

    - Weight side: for WEIGHT_QUIET cycles before the error response no
      weight burst was requested and none was outstanding or returning,
      while the job's stream was not yet wholly requested. The fetch then
      had no room, so neither the reorder buffer nor the decoder's input
      buffer was being drained.
    - Activation side: the quantize reads of the token up to the fault took
      at least QUANTIZE_SLOWER times as many cycles per beat as its absmax
      reads. The data port answers both passes alike, so the engine held the
      quantize reads back for room in the beat buffer.
    """
    tb = await start(dut, 124, w_spread=0, w_shuffle=False)
    cases = ((300, 16384, pk.PACK_2BIT, st.SCALE_ROW, 4, 2), (300, 32768, pk.PACK_5TRIT, st.SCALE_GROUP_MODE, 2, 1))
    # A case whose buffers were not both full is reported after the loop, so
    # the abort and RESUME of every case are still checked.
    missed = []
    for index, (n, k, packing, scale_mode, batch, token) in enumerate(cases):
        image = tb.factory.make(n, k, packing, scale_mode, batch=batch)
        d = image.desc
        beat = d.x_addr + token * d.x_stride + 64 * 320
        reads, restore = fail_second_read(tb, beat)
        watch = cocotb.start_soon(error_response_state(tb))
        failed = await abort_then_resume(tb, [image], jb.ERR_X_READ, beat, index)
        restore()
        assert not failed.blocks, f"row blocks written before the activation error: {failed.blocks}"
        assert len(reads) >= 2, f"the faulted beat was read {len(reads)} times"
        edge, bursts, outstanding, last_beat = watch.result()
        assert edge is not None, "no error response on an activation read"

        # weight side
        requested = sum(64 * (length + 1) for _, address, length, _ in tb.wport.bursts[:bursts]
                        if d.w_addr <= address < d.w_addr + d.w_len)
        last_move = max(tb.wport.ar_edges[bursts - 1] if bursts else 0, last_beat or 0)
        w_quiet = edge - last_move

        # activation side
        low = d.x_addr + token * d.x_stride
        token_ars = [e for e, kind, rid, address, length in tb.monitor.events
                     if kind == "AR" and rid == 1 and address <= low < address + 64 * (length + 1)]
        first_ar, second_ar = token_ars[0], next(e for e in token_ars if e > reads[0])
        absmax_rate = (second_ar - first_ar) / (2 * k // 64)
        quantize_rate = (edge - second_ar) / 320
        tb.log.info("case %d: error beat at edge %d, weight port still for %d cycles with %d bursts outstanding "
                    "and %d of %d bytes requested; absmax reads %.2f cycles per beat, quantize reads %.2f up to "
                    "the error", index, edge, w_quiet, outstanding, requested, d.w_len, absmax_rate, quantize_rate)
        if requested >= d.w_len:
            missed.append(f"case {index}: the whole weight stream was requested before the fault")
        if outstanding or w_quiet < WEIGHT_QUIET:
            missed.append(f"case {index}: the weight port moved {w_quiet} cycles before the fault with "
                          f"{outstanding} bursts outstanding, so the weight side may not have been full")
        if quantize_rate < QUANTIZE_SLOWER * absmax_rate:
            missed.append(f"case {index}: quantize reads at {quantize_rate:.2f} cycles per beat, absmax reads at "
                          f"{absmax_rate:.2f}, so the beat buffer did not hold them back")
    assert not missed, "; ".join(missed)


# ERRORS OF A LATER JOB

def first_edge(tb, kind, rid, low, high):
    for edge, event_kind, event_id, address, length in tb.monitor.events:
        if event_kind == kind and event_id == rid and address < high and address + 64 * (length + 1) > low:
            return edge
    return None


@cocotb.test()
async def test_error_next_job_found_early(dut):
    """Errors of job j + 1 found while job j runs: job j completes normally first.

    The read that carries the error must come before job j's completion
    record, or the case was not made.
    """
    tb = await start(dut, 116)
    for index, fault in enumerate(("descriptor", "activation", "weight", "activation read")):
        current = tb.factory.make(512, 1000, pk.PACKINGS[index % 3])
        following = tb.factory.make(100, 400, batch=2)
        current_slot = tb.model.slot_address(tb.model.head)
        following_slot = tb.model.slot_address((tb.model.head + 1) % tb.model.slots)
        fd = following.desc
        if fault == "descriptor":
            fd.reserved1 = 1
            code, location, low = jb.ERR_RESERVED, 0x38, following_slot
            kind, rid = "AR", 0
        elif fault == "activation":
            following.tokens[0][3] = 0x7FC0
            code, location, low = jb.ERR_X_NONFINITE, fd.x_addr + 6, fd.x_addr
            kind, rid = "AR", 1
        elif fault == "weight":
            offset = stream_byte(following, 0, 10)
            poison(following, offset, following.stream[offset] | 0xC0)
            code, location, low = jb.ERR_W_CODE, fd.w_addr + offset, fd.w_addr + offset
            kind, rid = "W", 0
        else:
            low = fd.x_addr + fd.x_stride + 64
            tb.add_fault("d_read", low)
            code, location = jb.ERR_X_READ, low
            kind, rid = "AR", 1
        await abort_then_resume(tb, [current, following], code, location, index)
        done = [edge for edge, event_kind, _, address, _ in tb.monitor.events
                if event_kind == "AW" and address == current_slot]
        assert len(done) == 1, f"job j's record written {len(done)} times"
        if kind == "W":
            reads = [tb.wport.ar_edges[i] for i, (_, address, length, _) in enumerate(tb.wport.bursts)
                     if address <= low < address + 64 * (length + 1)]
            read = reads[0] if reads else None
        else:
            read = first_edge(tb, kind, rid, low, low + 64)
        assert read is not None, f"{fault}: the faulty data was never read"
        tb.log.info("%s error of job j + 1 read %d cycles before job j's record", fault, done[0] - read)
        assert read < done[0], f"{fault}: job j + 1 read its faulty data only after job j completed"


# SEVERAL ERRORS IN ONE JOB

def plant_errors(tb, image, count):
    """Plant count errors of random kinds at random places. Returns their descriptions."""
    rng = tb.rng
    d = image.desc
    tiles = image_tiles(image)
    planted = []
    # any activation error comes before every weight error, so activation errors are kept rare
    kinds = ["weight read", "weight read", "scale", "scale", "output write", "output write", "short"]
    kinds += ["code"] * 3 if d.packing != pk.PACK_3OF4 else []
    if rng.random() < 0.25:
        kinds += ["activation", "activation read"]
    for _ in range(count):
        kind = kinds[int(rng.integers(0, len(kinds)))]
        if kind == "code":
            tile_index = int(rng.integers(0, len(tiles)))
            group = int(rng.integers(0, tiles[tile_index].rows * tiles[tile_index].groups))
            offset = stream_byte(image, tile_index, group)
            poison(image, offset, 0xFF)
            planted.append(f"code at {offset:#x}")
        elif kind == "scale":
            with_scales = [i for i, tile in enumerate(tiles) if tile.entries]
            tile_index = with_scales[int(rng.integers(0, len(with_scales)))]
            entry = int(rng.integers(0, tiles[tile_index].entries))
            offset = set_scale(image, tile_index, entry, 0x7F80 | int(rng.integers(0, 2)) << 15)
            planted.append(f"scale at {offset:#x}")
        elif kind == "weight read":
            beat = int(rng.integers(0, len(image.stream) // 64))
            tb.add_fault("w_read", d.w_addr + 64 * beat, bool(rng.integers(0, 2)))
            planted.append(f"weight read at beat {beat}")
        elif kind == "activation":
            t, k = int(rng.integers(0, d.batch)), int(rng.integers(0, d.k))
            image.tokens[t][k] = 0x7F80 | int(rng.integers(1, 128))
            planted.append(f"NaN at token {t} element {k}")
        elif kind == "activation read":
            t, beat = int(rng.integers(0, d.batch)), int(rng.integers(0, st.ceil_div(2 * d.k, 64)))
            tb.add_fault("d_read", d.x_addr + t * d.x_stride + 64 * beat, bool(rng.integers(0, 2)))
            planted.append(f"activation read at token {t} beat {beat}")
        elif kind == "output write":
            t, row = int(rng.integers(0, d.batch)), int(rng.integers(0, d.n))
            beat = (d.y_addr + t * d.y_stride + 2 * row) & ~63
            tb.add_fault("write", beat, bool(rng.integers(0, 2)))
            planted.append(f"output write at token {t} row {row}")
        else:
            cut = int(rng.integers(1, len(image.stream) // 64))
            d.w_len = min(d.w_len, 64 * cut)
            planted.append(f"stream cut to {cut} beats")
    return planted


@cocotb.test()
async def test_error_several_in_one_job(dut):
    """Two to four errors at random places in one job: the first in logical order is reported."""
    tb = await start(dut, 117)
    codes = []
    for round_index in range(4):
        batch = int(tb.rng.integers(1, 4))
        image = tb.factory.make(int(tb.rng.integers(200, 700)), int(tb.rng.integers(300, 1500)),
                                pk.PACKINGS[round_index % 3], st.SCALE_MODES[(round_index // 3 + round_index) % 3],
                                batch=batch)
        planted = plant_errors(tb, image, int(tb.rng.integers(2, 5)))
        tb.log.info("round %d: N %d, K %d, batch %d, errors %s", round_index, image.desc.n, image.desc.k,
                    batch, planted)
        full = full_job(tb, round_index)
        outcomes = await tb.run_jobs([image, full])
        assert len(outcomes) == 1 and outcomes[0].code != 0, f"model outcomes {[o.code for o in outcomes]}"
        codes.append(outcomes[0].code)
        tb.log.info("round %d: code %#x at %#x", round_index, outcomes[0].code, outcomes[0].location)
        tb.clear_faults()
        outcomes = await resume_and_check(tb, [full])
        expect_codes(outcomes, [0])
        await tb.clear_irq()
    tb.log.info("codes reported: %s", [hex(code) for code in codes])


# RESET

async def restart_after_reset(tb, images):
    """Check the block came out of reset clean, set the ring up again and run images."""
    await tb.restart(RING_BASE, RING_SLOTS)
    outcomes = await tb.run_jobs(images)
    expect_codes(outcomes, [0] * len(images))


@cocotb.test()
async def test_reset_sixteen_bursts(dut):
    """Reset with 16 weight bursts outstanding, then a job that fills the scratchpad and one more."""
    tb = await start(dut, 121)
    image = tb.factory.make(1024, 2048, pk.PACK_5TRIT)
    tb.place(image)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([image]))
    seen = await first_cycle(tb.dut, lambda: tb.wport.outstanding() >= 16, 20000)
    assert seen is not None, f"never 16 weight bursts outstanding, at most {tb.wport.outstanding()} at the end"
    assert tb.wport.outstanding() >= 16
    await tb.reset()
    await restart_after_reset(tb, [full_job(tb, 0), tb.factory.make(300, 900)])


@cocotb.test()
async def test_reset_error_drain(dut):
    """Reset while the engine drains its weight bursts after an error, before the error record."""
    tb = await start(dut, 122)
    image = tb.factory.make(1024, 2048)
    d = image.desc
    address = aligned_inside(image, 40)
    tb.wport.hold = hold = Hold(address)
    tb.add_fault("w_read", address)
    tb.place(image)
    forbidden = forbidden_outputs(tb, image, error_row(image, address))
    events = len(tb.monitor.events)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([image]))
    seen = await first_cycle(tb.dut, lambda: bool(tb.wport.error_beats), 20000)
    assert seen is not None, "the faulted weight beat was never sent"
    check_in_flight(tb, hold, address)
    await ClockCycles(tb.dut.clk, 40)
    slot = tb.model.slot_address(0)
    check_nothing_written(tb, forbidden, events)
    assert tb.wport.outstanding() > 0, "every weight burst returned before the reset"
    assert not [e for e in tb.monitor.events if e[1] == "AW" and e[3] == slot], "error record written before reset"
    tb.log.info("reset %d cycles after the error beat with %d bursts outstanding, ARs after the error: %d",
                now_cycle() - seen, tb.wport.outstanding(),
                sum(edge > seen + 4 for edge in tb.wport.ar_edges))
    await tb.reset()
    await restart_after_reset(tb, [full_job(tb, 1), tb.factory.make(300, 900, pk.PACK_3OF4)])


@cocotb.test()
async def test_reset_activation_loading(dut):
    """Reset while activations stream in on m_axi_d, then new jobs."""
    tb = await start(dut, 123)
    image = tb.factory.make(200, 8192, batch=8)
    tb.place(image)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([image]))
    dut = tb.dut
    beats = []

    def loading():
        if int(dut.m_axi_d_rvalid.value) and int(dut.m_axi_d_rready.value) and int(dut.m_axi_d_rid.value) == 1:
            beats.append(now_cycle())
        return len(beats) >= 1500

    seen = await first_cycle(dut, loading, 20000)
    assert seen is not None, f"only {len(beats)} activation beats arrived"
    await tb.reset()
    await restart_after_reset(tb, [full_job(tb, 2), tb.factory.make(64, 1000, batch=4)])
