import cocotb
import numpy as np

from env import now_cycle
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st
from test_top import expect_codes, start

SCRATCHPAD = 65536
WORD = 32

# The quantizer can lag its reads by a full beat buffer at 24 lanes, so a
# scratchpad write is taken to land within this many cycles of its read.
WRITE_LAG = 2048

# The middle job's tokens give its row block 0 enough tiles to outlast the
# last job's activation reads at 96 lanes, where the array is fastest.
MIDDLE_K = {1: (11000, 12501), 2: (6400, 7301)}  # K range by batch


def bytes_taken(image):
    return image.desc.batch * image.desc.k


def region(image):
    """Scratchpad bytes a job holds, which are whole words."""
    return jb.round_up(bytes_taken(image), WORD)


# RING ARITHMETIC
# A round queues a lead job, a middle job and a last job. The regions of the
# middle and last jobs add up to the whole ring, so the last job fits only once
# the lead job is freed, and its region ends where the middle job's begins.
# The sizes are also chosen so that, had the jobs been packed byte after byte
# from the end of the previous round, the last job would end a few bytes short
# of the middle job's first value and inside the same word. A writer that
# fills that word past the job's end then overwrites values the middle job
# reads again.

def packed_end(packed, sizes):
    return (packed + sum(sizes)) % SCRATCHPAD


def ends_in_first_word(packed, sizes):
    """Whether the last of the packed jobs ends before the second one starts and inside its first word."""
    middle = (packed + sizes[0]) % SCRATCHPAD
    gap = sizes[1] + sizes[2] - SCRATCHPAD
    last_byte = (middle + gap - 1) % SCRATCHPAD
    return gap < 0 and last_byte // WORD == middle // WORD


def check_round(packed, images):
    """Check the ring arithmetic of a round and return the packed position after it."""
    lead, middle, last = images
    sizes = [bytes_taken(image) for image in images]
    assert region(middle) + region(last) == SCRATCHPAD, "the last two regions must fill the ring"
    assert region(lead) + region(middle) + region(last) > SCRATCHPAD, "the last job must wait for the lead job"
    assert ends_in_first_word(packed, sizes), f"packed from {packed}, {sizes} does not end in the middle job's word"
    return packed_end(packed, sizes)


# CASE CHECK

def last_activation_read(tb, image):
    """Edge of the job's last activation AR on m_axi_d."""
    d = image.desc
    spans = [(d.x_addr + t * d.x_stride, d.x_addr + t * d.x_stride + jb.round_up(2 * d.k, 64))
             for t in range(d.batch)]
    edges = [edge for edge, kind, rid, address, _ in tb.monitor.events
             if kind == "AR" and rid == 1 and any(low <= address < high for low, high in spans)]
    assert edges, f"job {d.tag:#x}: no activation read seen"
    return edges[-1]


def weight_request_edge(tb, address):
    """Edge of the first weight AR whose burst holds the beat at address."""
    for (_, start_address, length, _), edge in zip(tb.wport.bursts, tb.wport.ar_edges):
        if start_address <= address < start_address + 64 * (length + 1):
            return edge
    raise AssertionError(f"no weight burst read {address:#x}")


def head_requests(tb, victim):
    """(row block, edge) of the weight request that gates each later slice-0 read of the victim.

    The array holds two tiles of tables, so the tables of tile i are built
    only after tile i - 2 has left the array, and that tile cannot leave
    before its weights were requested.
    """
    d = victim.desc
    tiles = st.tile_layout(d.n, d.k, d.packing, d.scale)
    return [(tile.block, weight_request_edge(tb, d.w_addr + 64 * tiles[index - 2].start))
            for index, tile in enumerate(tiles) if tile.slice == 0 and index >= 2]


def require_late_heads(tb, writer, victim, name):
    """The victim must read its first slice again after the writer's activations were written."""
    written = last_activation_read(tb, writer)
    requests = head_requests(tb, victim)
    late = [block for block, edge in requests if edge > written + WRITE_LAG]
    blocks = st.ceil_div(victim.desc.n, st.TILE_ROWS)
    last = max((edge for _, edge in requests), default=None)
    tb.log.info("%s: %d of %d row blocks of the victim read slice 0 after the last activation read of the "
                "job written next to it (+%d cycles), read at edge %d, last such weight request at edge %s",
                name, len(late), blocks, WRITE_LAG, written, last)
    assert late, f"{name}: every row block of the victim had read slice 0 before the other job's activations " \
                 f"were written (last activation read at edge {written}, last weight request that gates a " \
                 f"slice-0 read at edge {last}), so the case was not reached"


# OUTPUT CHECK

def output_mismatches(tb, outcomes):
    """Every output that differs from the model, as (job, tag, token, row, seen, model)."""
    found = []
    for outcome in outcomes:
        d = outcome.desc
        for block in outcome.blocks:
            for t in range(d.batch):
                address = (d.y_addr + t * d.y_stride + 2 * block.row0) % 2 ** tb.config.addr_w
                seen = np.frombuffer(tb.mem.read(address, 2 * block.rows), dtype="<u2")
                want = block.outputs[t]
                for r in np.flatnonzero(seen != want):
                    found.append((outcome.index, d.tag, t, block.row0 + int(r), int(seen[r]), int(want[r])))
    return found


def report_mismatches(tb, found):
    jobs = sorted({job for job, *_ in found})
    for job in jobs:
        rows = [(t, n, seen, want) for index, _, t, n, seen, want in found if index == job]
        tokens = sorted({t for t, *_ in rows})
        t, n, seen, want = rows[0]
        tb.log.error("job %d: %d outputs differ from the model over tokens %s, rows %d to %d, first t=%d n=%d "
                     "seen %#06x model %#06x", job, len(rows), tokens, min(r[1] for r in rows),
                     max(r[1] for r in rows), t, n, seen, want)


async def run_checked(tb, images):
    """Queue the jobs together, then compare every output with the model before the full check."""
    for image in images:
        d = image.desc
        tb.log.info("job tag %#x: B %d K %d N %d, %d scratchpad bytes (%d past a word)", d.tag, d.batch, d.k,
                    d.n, bytes_taken(image), bytes_taken(image) % WORD)
    first = now_cycle()
    outcomes = await tb.run_jobs(images, check=False)
    tb.log.info("jobs ran from edge %d to %d", first, now_cycle())
    expect_codes(outcomes, [0] * len(images))
    found = output_mismatches(tb, outcomes)
    if found:
        report_mismatches(tb, found)
    job, _, t, n, seen, want = found[0] if found else (None,) * 6
    assert not found, f"{len(found)} outputs differ from the model, first job {job} t={t} n={n} " \
                      f"seen {seen:#06x} model {want:#06x}"
    await tb.check(outcomes, images)
    await tb.clear_irq()
    return outcomes


# TESTS

@cocotb.test()
async def test_scratchpad_odd_then_full(dut):
    """B * K = 144 then a job of B * K = 65,536 (batch 2, K = 32,768, N = 512) queued behind it.

    The second job's region starts at byte 160 and wraps onto its own first
    word. Packed byte after byte, it would start 16 bytes into a word, and its
    last partial word would share a word with its first 16 values of token 0.
    Row block 1 reads them again after the whole job was written.
    """
    tb = await start(dut, 101)
    odd = tb.factory.make(8, 144, pk.PACK_5TRIT, st.SCALE_ROW, batch=1)
    full = tb.factory.make(512, 32768, pk.PACK_2BIT, st.SCALE_ROW, batch=2)
    await run_checked(tb, [odd, full])
    require_late_heads(tb, full, full, "full job")


@cocotb.test()
async def test_scratchpad_exact_fill(dut):
    """Two rounds in which the middle and last regions fill the ring exactly.

    The first round starts at byte 0 with a lead job of B * K = 144, a middle
    job of K = 11,000 (24 bytes past a word) and a last job whose B * K is
    65,536 less the middle job's region. Packed byte after byte, the last job
    would end 8 bytes short of the middle job and 8 bytes into its first word.
    In the second round the packed middle job would start 17 bytes into a
    word, and the middle and last jobs each end 8 bytes short of a word, so
    the packed last job would end one byte into the middle job's first word.
    """
    tb = await start(dut, 102)
    packed = 0
    rounds = [
        [(1, 144, 8, pk.PACK_5TRIT, st.SCALE_ROW),
         (1, 11000, 300, pk.PACK_3OF4, st.SCALE_TENSOR),
         (2, 27264, 8, pk.PACK_2BIT, st.SCALE_ROW)],
        [(1, 137, 4, pk.PACK_2BIT, st.SCALE_TENSOR),
         (2, 6700, 300, pk.PACK_2BIT, st.SCALE_GROUP_MODE),
         (8, 6515, 6, pk.PACK_5TRIT, st.SCALE_ROW)],
    ]
    for round_index, shapes in enumerate(rounds):
        images = [tb.factory.make(n, k, packing, scale, batch=batch) for batch, k, n, packing, scale in shapes]
        packed = check_round(packed, images)
        await run_checked(tb, images)
        require_late_heads(tb, images[2], images[1], f"round {round_index}")


def sweep_round(rng, factory, packed):
    """A lead job, a middle job of two row blocks and a last job that closes the ring against it.

    No B * K is a multiple of 32, and the middle and last jobs together fall
    2 to 16 bytes short of whole words, which leaves the lead job several
    offsets in a word to choose from.
    """
    while True:
        middle_batch = int(rng.integers(1, 3))
        middle_k = int(rng.integers(*MIDDLE_K[middle_batch]))
        middle = middle_batch * middle_k
        middle_short = jb.round_up(middle, WORD) - middle
        last_short = int(rng.integers(1, WORD))
        last = SCRATCHPAD - jb.round_up(middle, WORD) - last_short
        batches = [b for b in range(2, jb.MAX_BATCH + 1) if last % b == 0 and last // b <= jb.MAX_K]
        if middle_short and middle_short + last_short <= WORD // 2 and batches:
            break
    last_batch = int(rng.choice(batches))
    while True:
        lead_batch = int(rng.integers(1, 5))
        lead_k = int(rng.integers(128, 751))
        lead = lead_batch * lead_k
        if lead % WORD and ends_in_first_word(packed, [lead, middle, last]):
            break
    shapes = [(int(rng.integers(1, 41)), lead_k, lead_batch),
              (int(rng.integers(257, 301)), middle_k, middle_batch),
              (int(rng.integers(1, 17)), last // last_batch, last_batch)]
    return [factory.make(n, k, int(rng.integers(0, 3)), int(rng.choice(st.SCALE_MODES)), batch=batch)
            for n, k, batch in shapes]


@cocotb.test()
async def test_scratchpad_odd_sweep(dut):
    """Three seeded rounds of three queued jobs, every B * K past a word boundary, with no reset between.

    Each round closes the ring exactly against its middle job, whose row
    block 1 reads its values again after the last job was written.
    """
    tb = await start(dut, 103)
    rng = np.random.default_rng(1030)
    packed = 0
    for round_index in range(3):
        images = sweep_round(rng, tb.factory, packed)
        packed = check_round(packed, images)
        await run_checked(tb, images)
        require_late_heads(tb, images[2], images[1], f"round {round_index}")
