"""Unit tests of the build R correction unit."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from bench_clock import start_clock_in_reset
from cor_model import (ACC_W, JI_W, SCALE_GROUP, SCALE_ROW, SCALE_TENSOR, Job, ceil_div,
                       e4m3)

LANES = int(os.environ.get("LANES", "96"))
QUARTERS = 96 // LANES
TIMEOUT_CYCLES = 200000
LUT_QUEUE = 8  # correction entries the array can hold ahead of its lane rows
TSUM_W = 24
CLOCK_PS = 10000


# DRIVE POINT
# Inputs change at a random time after each rising edge, in the high phase or
# the low phase, as flop outputs and the logic after them would. The clock gate
# model is a latch, so a change on an edge would hide a race that silicon has.
def drive_delay(rng):
    """Picoseconds from the rising edge to the drive point, never on an edge."""
    delay = rng.randrange(1, CLOCK_PS - 1)
    return delay + 1 if delay >= CLOCK_PS // 2 else delay


def to_signed(value, bits=ACC_W):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Bench:
    """Cycle-based drivers in the roles of the sequencer, decoder, table builder and array."""

    def __init__(self, dut, seed, cv_ready_p=1.0, beat_p=1.0, tc_p=1.0, chunk_gap=(0, 3),
                 shuffle=False, repeat_p=0.0, extra_p=0.5, array_p=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        # A separate generator keeps the stimulus of a seed the same at any drive point
        self.drive_rng = random.Random(cocotb.RANDOM_SEED)
        self.cv_ready_p, self.beat_p, self.tc_p = cv_ready_p, beat_p, tc_p
        self.chunk_gap, self.shuffle = chunk_gap, shuffle
        self.repeat_p, self.extra_p, self.array_p = repeat_p, extra_p, array_p
        self.cycle = 0
        self.job_words = [0, 0]
        self.tsums = [[0] * 8, [0] * 8]
        self.reset_streams()

    def reset_streams(self):
        self.commands = deque()
        self.source = deque()  # ("of" | "rs", beat) in stream order
        self.fifo = {"of": deque(), "rs": deque()}
        self.tables = deque()  # (lrows, last quarter, chunk pulses)
        self.expected = deque()
        self.jobs = []
        self.remaining = []
        self.slot_queue = [deque(), deque()]
        self.active = [None, None]
        self.pending = {}
        self.tc_valid = False
        self.of_valid = False
        self.rs_valid = False
        self.cv_ready = 0
        self.free_banks = 2
        self.sending = deque()
        self.gap = 0
        self.table_done = deque()  # tables built, in order, for the array
        self.array_left = None
        self.array_last = False
        self.release_due = []
        self.lut_queue = 0
        self.received = 0
        self.checked = 0
        self.errors = []

    # LOADING
    # A job's record and token sums are set once the previous job of its slot
    # has all its entries, and its tile commands wait for them, as in the sequencer.
    def load(self, job):
        rng = self.rng
        job_id = len(self.jobs)
        self.jobs.append(job)
        self.remaining.append(sum(t.lrows for t in job.tiles) * job.batch)
        self.slot_queue[job.slot].append(job_id)
        for t in job.tiles:
            self.commands.append((t.command(), job_id))
            self.source.extend(("of", beat) for beat in t.offset_beats(rng))
            self.source.extend(("rs", beat) for beat in t.residual_beats(rng))
        for t, token in job.passes():
            self.expected.extend((job_id, want) for want in t.expected(token))
            for quarter in range(QUARTERS):
                self.tables.append((t.lrows, quarter == QUARTERS - 1,
                                    self.chunk_pulses(t, token, quarter)))
        self.activate()

    def activate(self):
        changed = False
        for slot in range(2):
            holder = self.active[slot]
            if self.slot_queue[slot] and (holder is None or self.remaining[holder] == 0):
                job_id = self.slot_queue[slot].popleft()
                job = self.jobs[job_id]
                self.active[slot] = job_id
                self.job_words[slot] = job.job_info()
                self.tsums[slot] = job.token_sums() + [0] * (8 - job.batch)
                changed = True
        if changed:
            self.drive("prs_seq_job_info", self.job_words[0] | (self.job_words[1] << JI_W))
            tsum = 0
            for slot in range(2):
                for token in range(8):
                    value = self.tsums[slot][token] & ((1 << TSUM_W) - 1)
                    tsum |= value << ((8 * slot + token) * TSUM_W)
            self.drive("prs_act_tsum", tsum)

    def chunk_pulses(self, t, token, quarter):
        """The chunks a table builder reads for one table, and the last flag."""
        rng = self.rng
        if QUARTERS > 1:
            if t.packed:
                chunks = [(3 * quarter + c) % 4 for c in range(3)]
            else:
                chunks = [3 * quarter + c for c in range(3)]
        else:
            count = 4 if t.packed else 12
            chunks = [c for c in range(count) if 32 * c < t.kw or rng.random() < self.extra_p]
        if self.shuffle:
            rng.shuffle(chunks)
        pulses = []
        for c in chunks:
            pulses.append([c, t.chunk(token, c), 0])
            if rng.random() < self.repeat_p:
                pulses.append([c, t.chunk(token, c), 0])
        if quarter == QUARTERS - 1:
            pulses[-1][2] = 1
        return pulses

    # RESET AND DRIVING
    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("prs_seq_job_info", "prs_seq_tc_cor_valid", "prs_seq_tc_cor",
                     "prs_dec_of_valid", "prs_dec_of_data", "prs_dec_rs_valid", "prs_dec_rs_data",
                     "prs_act_tsum", "prs_tbl_qs_valid", "prs_tbl_qs_chunk", "prs_tbl_qs_data",
                     "prs_tbl_qs_last", "prs_lut_cv_ready", "prs_seq_flush"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.check_quiet()
        await Timer(drive_delay(self.drive_rng), unit="ps")
        dut.rst_n.value = 1
        await ReadOnly()
        assert int(dut.prs_cor_tc_ready.value) == 0, "command ready in the first cycle after reset"

    def check_quiet(self):
        dut = self.dut
        for name in ("prs_cor_tc_ready", "prs_cor_of_ready", "prs_cor_rs_ready",
                     "prs_cor_cv_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    def drive(self, name, value):
        self.pending[name] = value

    def apply(self):
        for name, value in self.pending.items():
            getattr(self.dut, name).value = value
        self.pending = {}

    def step(self):
        """Sample at a drive point and choose the inputs of the next cycle."""
        dut = self.dut
        rng = self.rng

        # tile commands
        if self.tc_valid and int(dut.prs_cor_tc_ready.value):
            self.commands.popleft()
            self.tc_valid = False
        self.activate()
        if (not self.tc_valid and self.commands and rng.random() < self.tc_p
                and self.commands[0][1] in self.active):
            self.tc_valid = True
            self.drive("prs_seq_tc_cor", self.commands[0][0])
        self.drive("prs_seq_tc_cor_valid", int(self.tc_valid))

        # decoder: beats enter two-entry queues in stream order
        for kind in ("of", "rs"):
            valid = getattr(self, kind + "_valid")
            if valid and int(getattr(dut, f"prs_cor_{kind}_ready").value):
                self.fifo[kind].popleft()
        if self.source and rng.random() < self.beat_p:
            kind = self.source[0][0]
            if len(self.fifo[kind]) < 2:
                self.fifo[kind].append(self.source.popleft()[1])
        for kind in ("of", "rs"):
            valid = bool(self.fifo[kind])
            setattr(self, kind + "_valid", valid)
            self.drive(f"prs_dec_{kind}_valid", int(valid))
            if valid:
                self.drive(f"prs_dec_{kind}_data", self.fifo[kind][0])

        # correction entries
        if self.cv_ready and int(dut.prs_cor_cv_valid.value):
            self.check_entry(int(dut.prs_cor_cv_data.value))
            self.lut_queue += 1
        self.cv_ready = int(self.lut_queue < LUT_QUEUE and rng.random() < self.cv_ready_p)
        self.drive("prs_lut_cv_ready", self.cv_ready)

        # array: quarter passes take their lane rows, the last quarter takes entries
        for due in list(self.release_due):
            if due <= self.cycle:
                self.release_due.remove(due)
                self.free_banks += 1
        if self.array_left is None and self.table_done:
            self.array_left, self.array_last = self.table_done.popleft()
        if self.array_left is not None and rng.random() < self.array_p:
            if not self.array_last:
                self.array_left -= 1
            elif self.lut_queue > 0:
                self.lut_queue -= 1
                self.array_left -= 1
            if self.array_left == 0:
                self.array_left = None
                self.release_due.append(self.cycle + rng.randint(1, 3))

        # table builder: one table per free bank, chunk pulses spaced out
        self.drive("prs_tbl_qs_valid", 0)
        self.drive("prs_tbl_qs_last", 0)
        if not self.sending and self.tables and self.free_banks > 0:
            self.free_banks -= 1
            lrows, last, pulses = self.tables.popleft()
            self.sending = deque(pulses)
            self.sending_table = (lrows, last)
            self.gap = rng.randint(*self.chunk_gap)
        elif self.sending:
            if self.gap > 0:
                self.gap -= 1
            else:
                chunk, data, last = self.sending.popleft()
                self.drive("prs_tbl_qs_valid", 1)
                self.drive("prs_tbl_qs_chunk", chunk)
                self.drive("prs_tbl_qs_data", data)
                self.drive("prs_tbl_qs_last", last)
                self.gap = rng.randint(*self.chunk_gap)
                if not self.sending:
                    self.table_done.append(self.sending_table)
        self.cycle += 1

    def check_entry(self, data):
        got = [(data >> (ACC_W * j)) & ((1 << ACC_W) - 1) for j in range(3)]
        if not self.expected:
            self.errors.append(f"cycle {self.cycle}: unexpected entry {got}")
            return
        job_id, want = self.expected.popleft()
        self.remaining[job_id] -= 1
        if want is not None:
            if got != want:
                self.errors.append(
                    f"entry {self.received}: got {[to_signed(v) for v in got]}, "
                    f"expected {[to_signed(v) for v in want]}")
            self.checked += 1
        self.received += 1

    def done(self):
        return (not self.expected and not self.tables and not self.sending and not self.commands
                and not self.source and self.array_left is None and not self.table_done)

    # Inputs chosen in one step are driven at the next drive point, ahead of
    # the rising edge that samples them. The step reads every output before
    # its writes take effect.
    async def drive_point(self):
        await RisingEdge(self.dut.clk)
        await Timer(drive_delay(self.drive_rng), unit="ps")

    async def cycle_once(self):
        await self.drive_point()
        self.apply()
        self.step()

    async def run(self, limit=TIMEOUT_CYCLES):
        for _ in range(limit):
            await self.cycle_once()
            if self.errors or self.done():
                break
        for _ in range(30):
            await self.cycle_once()
        assert not self.errors, "\n".join(self.errors[:5])
        assert not self.expected, f"{len(self.expected)} entries missing after {self.cycle} cycles"
        assert int(self.dut.prs_cor_cv_valid.value) == 0, "entry left over"
        return self.cycle

    async def flush(self):
        dut = self.dut
        await self.drive_point()
        self.apply()
        dut.prs_seq_flush.value = 1
        for name in ("prs_seq_tc_cor_valid", "prs_dec_of_valid", "prs_dec_rs_valid",
                     "prs_tbl_qs_valid", "prs_lut_cv_ready"):
            getattr(dut, name).value = 0
        await self.drive_point()
        dut.prs_seq_flush.value = 0
        self.reset_streams()
        assert int(dut.prs_cor_cv_valid.value) == 0, "entry after the flush"
        assert int(dut.prs_cor_of_ready.value) == 0, "offset ready after the flush"
        assert int(dut.prs_cor_rs_ready.value) == 0, "residual ready after the flush"
        assert int(dut.prs_cor_tc_ready.value) == 1, "no command ready after the flush"
        self.step()


async def start(dut, seed, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    dut._log.info("drive points from seed %d, stimulus from seed %d", cocotb.RANDOM_SEED, seed)

    start_clock_in_reset(dut, CLOCK_PS, "ps")
    await bench.reset()
    return bench


async def run_jobs(dut, specs, seed, **kwargs):
    """specs: (slot, n, k, batch, smode, job options) in tile command order."""
    bench = await start(dut, seed, **kwargs)
    rng = random.Random(seed + 1000)
    jobs = []
    for slot, n, k, batch, smode, options in specs:
        job = Job(rng, slot, n, k, batch, smode, **options)
        bench.load(job)
        jobs.append(job)
    cycles = await bench.run()
    assert bench.checked == bench.received > 0, "no entry compared"
    dut._log.info("%d entries compared in %d cycles", bench.checked, cycles)
    return bench, jobs


BOTH = {"affine": True, "residuals": True}
AFFINE = {"affine": True, "residuals": False}
RESIDUALS = {"affine": False, "residuals": True}
NEITHER = {"affine": False, "residuals": False}


# SCALE GRANULARITIES, UNPACKED
@cocotb.test()
async def group_unpacked_both(dut):
    """Three slices, the last with two scale groups, two row blocks."""
    await run_jobs(dut, [(0, 300, 1000, 1, SCALE_GROUP, BOTH)], seed=1)


@cocotb.test()
async def row_unpacked_both_batch3(dut):
    await run_jobs(dut, [(0, 40, 1000, 3, SCALE_ROW, BOTH)], seed=2, cv_ready_p=0.6)


@cocotb.test()
async def tensor_two_jobs(dut):
    """Per-tensor offsets of two jobs in both slots, each kept for its whole job."""
    await run_jobs(dut, [(0, 20, 900, 2, SCALE_TENSOR, BOTH), (1, 270, 500, 1, SCALE_TENSOR, BOTH),
                         (0, 5, 1200, 3, SCALE_TENSOR, AFFINE)], seed=3, cv_ready_p=0.8)


# PACKED TILES
@cocotb.test()
async def packed_all_granularities(dut):
    """K of 128 and a last slice of 116, with row counts that leave thirds empty."""
    await run_jobs(dut, [(0, 10, 128, 1, SCALE_GROUP, BOTH), (1, 11, 500, 3, SCALE_ROW, BOTH),
                         (0, 259, 116, 1, SCALE_TENSOR, BOTH), (1, 7, 40, 2, SCALE_GROUP, BOTH)],
                   seed=4, cv_ready_p=0.7)


@cocotb.test()
async def packed_offsets_only(dut):
    await run_jobs(dut, [(0, 256, 128, 1, SCALE_GROUP, AFFINE), (1, 100, 500, 3, SCALE_ROW, AFFINE),
                         (0, 8, 1, 1, SCALE_TENSOR, AFFINE)], seed=5)


# FLAGS
@cocotb.test()
async def affine_only(dut):
    await run_jobs(dut, [(0, 30, 800, 2, SCALE_GROUP, AFFINE), (1, 30, 800, 2, SCALE_ROW, AFFINE)],
                   seed=6, cv_ready_p=0.5)


@cocotb.test()
async def residuals_only(dut):
    await run_jobs(dut, [(0, 30, 800, 2, SCALE_GROUP, RESIDUALS),
                         (1, 30, 130, 3, SCALE_ROW, RESIDUALS),
                         (0, 9, 700, 1, SCALE_TENSOR, RESIDUALS)], seed=7)


@cocotb.test()
async def no_flags_gives_zero(dut):
    await run_jobs(dut, [(0, 20, 500, 2, SCALE_GROUP, NEITHER),
                         (1, 20, 100, 1, SCALE_ROW, NEITHER)], seed=8)


# RESIDUAL ENTRIES
@cocotb.test()
async def residual_corner_values(dut):
    """Padded tail, two entries on one element, subnormals, 448 and -0."""
    mix = {"tail": 3, "dup": 3, "subnormal": 2, "max": 2, "negzero": 2, "empty": 2, "normal": 1}
    await run_jobs(dut, [(0, 60, 1000, 2, SCALE_GROUP, dict(BOTH, residual_mix=mix)),
                         (1, 50, 600, 1, SCALE_ROW, dict(BOTH, residual_mix=mix)),
                         (0, 13, 90, 2, SCALE_TENSOR, dict(BOTH, residual_mix=mix))],
                   seed=9, extra_p=0.0)


@cocotb.test()
async def stale_slice_tail(dut):
    """Short slices after full ones, chunks past K never sent, residuals into the tail.

    The slice buffers still hold the previous passes' values past K, so an index
    in the padded tail must add zero without relying on the buffer.
    """
    mix = {"tail": 6, "normal": 1}
    await run_jobs(dut, [(0, 9, 400, 2, SCALE_ROW, dict(BOTH, residual_mix=mix)),
                         (1, 12, 1000, 1, SCALE_GROUP, dict(BOTH, residual_mix=mix))],
                   seed=10, extra_p=0.0)


@cocotb.test()
async def extremes_full_k(dut):
    """Largest token sums, offsets and residuals over K = 32,768."""
    mix = {"max": 1}
    await run_jobs(dut, [(0, 3, 32768, 1, SCALE_ROW, dict(BOTH, q_mode="max", offset_mode="min",
                                                             residual_mix=mix)),
                         (1, 4, 32768, 1, SCALE_TENSOR, dict(BOTH, q_mode="min",
                                                              offset_mode="max",
                                                              residual_mix=mix)),
                         (0, 3, 384, 2, SCALE_GROUP, dict(BOTH, q_mode="max", offset_mode="min",
                                                          residual_mix=mix))], seed=11)


# FLOW CONTROL
@cocotb.test()
async def chunks_shuffled_and_repeated(dut):
    await run_jobs(dut, [(0, 50, 1000, 3, SCALE_GROUP, BOTH), (1, 20, 128, 2, SCALE_ROW, BOTH)],
                   seed=12, shuffle=True, repeat_p=0.3, chunk_gap=(0, 0))


@cocotb.test()
async def slow_everything(dut):
    await run_jobs(dut, [(0, 30, 900, 3, SCALE_GROUP, BOTH), (1, 31, 127, 2, SCALE_ROW, BOTH)],
                   seed=13, cv_ready_p=0.3, beat_p=0.3, tc_p=0.3, chunk_gap=(0, 12),
                   array_p=0.5)


@cocotb.test()
async def fast_array(dut):
    """Entries are taken every cycle, so the unit must keep one lane row per cycle."""
    bench, _ = await run_jobs(dut, [(0, 256, 384, 2, SCALE_GROUP, BOTH)], seed=14,
                              chunk_gap=(0, 0))
    passes = 2 * QUARTERS
    budget = 256 * passes + 60 * passes
    assert bench.cycle < budget + 100, f"{bench.cycle} cycles for 512 lane rows"


@cocotb.test()
async def random_shapes(dut):
    rng = random.Random(15)
    specs = []
    for index in range(8):
        flags = rng.choice([BOTH, BOTH, AFFINE, RESIDUALS])
        specs.append((index % 2, rng.choice([1, 2, 3, 4, 7, 8, 100, 257]),
                      rng.choice([1, 31, 32, 33, 127, 128, 129, 200, 384, 385, 700, 1000]),
                      rng.randint(1, 8), rng.choice([SCALE_TENSOR, SCALE_ROW, SCALE_GROUP]),
                      flags))
    dut._log.info("shapes %s", specs)
    await run_jobs(dut, specs, seed=15, cv_ready_p=0.8, beat_p=0.7, shuffle=True, repeat_p=0.1)


# FLUSH
@cocotb.test()
async def flush_mid_tile(dut):
    """An aborted job whose second tile holds an index past 384 and a NaN, then a clean tile."""
    bench = await start(dut, seed=16)
    rng = random.Random(16)
    bench.load(Job(rng, 0, 40, 1000, 2, SCALE_GROUP, bad_tile=1, **BOTH))
    for _ in range(2000):
        await bench.cycle_once()
        assert not bench.errors, "\n".join(bench.errors[:5])
        if bench.received > 2 * 40 + 20:
            break
    assert bench.received > 2 * 40 + 20, "the aborted job did not reach its second tile"
    await bench.flush()
    bench.load(Job(rng, 0, 20, 300, 3, SCALE_ROW, **BOTH))
    bench.load(Job(rng, 1, 5, 100, 1, SCALE_GROUP, **BOTH))
    await bench.run()
    assert bench.checked == bench.received > 0


@cocotb.test()
async def model_spot_values(dut):
    """The model's decoding of E4M3 against hand values."""
    assert e4m3(0x7E) == 448 * 512
    assert e4m3(0xFE) == -448 * 512
    assert e4m3(0x01) == 1
    assert e4m3(0x38) == 512
    assert e4m3(0x80) == 0
    assert e4m3(0x7F) is None
    assert ceil_div(385, 384) == 2
    await run_jobs(dut, [(0, 1, 1, 1, SCALE_ROW, BOTH)], seed=17)
