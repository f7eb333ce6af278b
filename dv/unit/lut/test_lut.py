"""Unit tests of the lookup-accumulate array."""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from bench_clock import start_clock_in_reset
from lut_model import ACC_W, BUILD_R, SCALE_GROUP, SCALE_ROW, SCALE_TENSOR, Job

CREDITS = 16
TIMEOUT_CYCLES = 60000
PERIOD_NS = 10


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Bench:
    """Cycle-based drivers for the tile command, lane row, table and credit ports."""

    def __init__(self, dut, seed, lr_stall=0.0, tc_stall=0.0, tw_gap=0.0, credit_delay=(1, 4),
                 table_delay=0, reuse_tables=False, cv_stall=0.0, cv_hold=0, cv_start=0):
        self.dut = dut
        self.rng = random.Random(seed)
        # A separate generator places the input changes in the cycle, so the
        # stimulus itself is the same for a given seed.
        self.drive_rng = random.Random(seed + 1)
        self.lr_stall = lr_stall
        self.tc_stall = tc_stall
        self.tw_gap = tw_gap
        self.credit_delay = credit_delay
        self.table_delay = table_delay
        self.reuse_tables = reuse_tables
        self.cv_stall = cv_stall
        self.cv_hold = cv_hold
        self.cv_start = cv_start
        self.bank_contents = [None, None]
        self.cycle = 0
        self.reset_streams()

    def reset_streams(self):
        self.commands = deque()
        self.rows = deque()
        self.passes = deque()
        self.expected = deque()
        self.tc_valid = False
        self.lr_valid = False
        self.cv_entries = deque()
        self.cv_valid = False
        self.cv_wait = 0
        self.cv_refused = 0
        self.free_banks = 2
        self.bank = 0
        self.table_queue = deque()
        self.table_wait = 0
        self.tdone_pending = False
        self.credit_due = []
        self.outstanding = 0
        self.trels = 0
        self.received = 0
        self.errors = []
        self.pending = {}

    def load(self, job):
        self.commands.extend(tile.command() for tile in job.tiles)
        self.rows.extend(job.lane_rows())
        self.passes.extend(job.passes())
        self.expected.extend(job.expected_bundles())
        self.cv_entries.extend(job.cv_entries())
        self.pass_count = getattr(self, "pass_count", 0) + len(list(job.passes()))

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("prs_seq_tc_lut_valid", "prs_dec_lr_valid", "prs_tbl_tw_valid",
                     "prs_tbl_tw_lane", "prs_tbl_tw_rep", "prs_tbl_tdone",
                     "prs_dq_credit", "prs_seq_flush", "prs_seq_tc_lut", "prs_dec_lr_data",
                     "prs_tbl_tw_data", "prs_cor_cv_valid",
                     "prs_cor_cv_data"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
            assert int(dut.prs_lut_tc_ready.value) == 0
            assert int(dut.prs_lut_lr_ready.value) == 0
            assert int(dut.prs_lut_sp_valid.value) == 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, name, value):
        self.pending[name] = value

    def apply(self):
        for name, value in self.pending.items():
            getattr(self.dut, name).value = value
        self.pending = {}

    def step(self):
        """Sample outputs just before a rising edge and choose the inputs of the next cycle.

        The outputs seen here are the ones the inputs already applied in this
        cycle meet at the coming edge.
        """
        dut = self.dut
        rng = self.rng

        # tile commands
        if self.tc_valid and int(dut.prs_lut_tc_ready.value):
            self.commands.popleft()
            self.tc_valid = False
        if not self.tc_valid and self.commands and rng.random() >= self.tc_stall:
            self.tc_valid = True
            self.drive("prs_seq_tc_lut", self.commands[0])
        self.drive("prs_seq_tc_lut_valid", int(self.tc_valid))

        # lane rows, valid held until taken
        if self.lr_valid and int(dut.prs_lut_lr_ready.value):
            self.rows.popleft()
            self.lr_valid = False
        if not self.lr_valid and self.rows and rng.random() >= self.lr_stall:
            self.lr_valid = True
            self.drive("prs_dec_lr_data", self.rows[0])
        self.drive("prs_dec_lr_valid", int(self.lr_valid))

        # correction entries, valid held until taken; cv_hold withholds each
        # entry for that many cycles after the previous one was taken
        if self.cv_valid and int(dut.prs_lut_cv_ready.value):
            self.cv_entries.popleft()
            self.cv_valid = False
            self.cv_wait = self.cv_hold
        elif self.cv_valid:
            self.cv_refused += 1
        if self.cv_wait:
            self.cv_wait -= 1
        elif self.cycle < self.cv_start:
            pass
        elif not self.cv_valid and self.cv_entries and rng.random() >= self.cv_stall:
            self.cv_valid = True
            mask = (1 << ACC_W) - 1
            self.drive("prs_cor_cv_data",
                       sum((value & mask) << (ACC_W * j) for j, value in enumerate(self.cv_entries[0])))
        self.drive("prs_cor_cv_valid", int(self.cv_valid))

        # table builder: bank released on trel
        if int(dut.prs_lut_trel.value):
            self.trels += 1
            self.free_banks += 1
            if self.free_banks > 2:
                self.errors.append(f"cycle {self.cycle}: trel with both banks free")
        self.drive("prs_tbl_tw_valid", 0)
        self.drive("prs_tbl_tdone", 0)
        if self.tdone_pending:
            self.drive("prs_tbl_tdone", 1)
            self.tdone_pending = False
            self.bank ^= 1
        elif self.table_queue:
            if rng.random() >= self.tw_gap:
                lane, rep, data = self.table_queue.popleft()
                self.drive("prs_tbl_tw_valid", 1)
                self.drive("prs_tbl_tw_lane", lane)
                self.drive("prs_tbl_tw_rep", rep)
                self.drive("prs_tbl_tw_data", data)
                if not self.table_queue:
                    self.tdone_pending = True
        elif self.passes and self.free_banks > 0:
            if self.table_wait < self.table_delay:
                self.table_wait += 1
            else:
                self.table_wait = 0
                tile, token, quarter = self.passes.popleft()
                self.free_banks -= 1
                writes = tile.table_writes(token, quarter)
                if self.reuse_tables and self.bank_contents[self.bank] == writes:
                    self.tdone_pending = True
                else:
                    self.table_queue.extend(writes)
                self.bank_contents[self.bank] = writes

        # spans and credits
        if int(dut.prs_lut_sp_valid.value):
            self.check_bundle()
            self.outstanding += 1
            if self.outstanding > CREDITS:
                self.errors.append(f"cycle {self.cycle}: more than {CREDITS} bundles in flight")
            self.credit_due.append(self.cycle + rng.randint(*self.credit_delay))
        self.drive("prs_dq_credit", 0)
        if self.credit_due and min(self.credit_due) <= self.cycle:
            self.credit_due.remove(min(self.credit_due))
            self.outstanding -= 1
            self.drive("prs_dq_credit", 1)
        self.cycle += 1

    def check_bundle(self):
        dut = self.dut
        mask = int(dut.prs_lut_sp_mask.value)
        value = int(dut.prs_lut_sp_value.value)
        row = int(dut.prs_lut_sp_row.value)
        token = int(dut.prs_lut_sp_token.value)
        end = int(dut.prs_lut_sp_end.value)
        got_values = {j: to_signed(value >> (ACC_W * j), ACC_W) for j in range(3) if mask >> j & 1}
        if not self.expected:
            self.errors.append(f"cycle {self.cycle}: unexpected bundle mask {mask} row {row}")
            return
        exp_mask, exp_values, exp_row, exp_token, exp_end = self.expected.popleft()
        exp_mask_bits = sum(1 << j for j in exp_mask)
        bad = (mask != exp_mask_bits or got_values != exp_values or token != exp_token
               or end != int(exp_end) or (exp_row is not None and row != exp_row))
        if bad:
            self.errors.append(
                f"bundle {self.received}: got mask {mask:03b} values {got_values} row {row} "
                f"token {token} end {end}, expected mask {exp_mask_bits:03b} values {exp_values} "
                f"row {exp_row} token {exp_token} end {int(exp_end)}")
        self.received += 1

    def done(self):
        return (not self.expected and not self.credit_due and self.trels == self.pass_count
                and not self.cv_entries)

    async def cycle_once(self):
        """One clock cycle, with the inputs changed at a random point in it.

        The inputs change just after the rising edge, as a flop drives them,
        at the falling edge, or later while the clock is low, as at the end of
        a long combinational path. The clock gates' latches must pass each of
        these to the next rising edge. Outputs are sampled 1 ns before it.
        """
        clk = self.dut.clk
        await RisingEdge(clk)
        place = self.drive_rng.randrange(3)
        if place == 0:
            await Timer(1, unit="ns")
            self.apply()
            await FallingEdge(clk)
            settle = PERIOD_NS // 2 - 1
        elif place == 1:
            await FallingEdge(clk)
            self.apply()
            settle = PERIOD_NS // 2 - 1
        else:
            await FallingEdge(clk)
            delay = self.drive_rng.randint(1, PERIOD_NS // 2 - 2)
            await Timer(delay, unit="ns")
            self.apply()
            settle = PERIOD_NS // 2 - 1 - delay
        await Timer(settle, unit="ns")
        await ReadOnly()
        self.step()

    async def run(self, limit=TIMEOUT_CYCLES):
        for _ in range(limit):
            await self.cycle_once()
            if self.errors:
                break
            if self.done():
                break
        for _ in range(20):
            await self.cycle_once()
        assert not self.errors, "\n".join(self.errors[:5])
        assert not self.expected, f"{len(self.expected)} bundles missing after {self.cycle} cycles"
        assert self.trels == self.pass_count, f"{self.trels} trel pulses for {self.pass_count} passes"
        assert self.outstanding == 0
        assert not self.cv_entries, f"{len(self.cv_entries)} correction entries not taken"
        return self.cycle


async def start(dut, seed=1, **kwargs):
    bench = Bench(dut, seed, **kwargs)

    start_clock_in_reset(dut, PERIOD_NS, "ns")
    await bench.reset()
    return bench


async def run_jobs(dut, shapes, seed=1, periodic=False, cv_extreme=False, **kwargs):
    bench = await start(dut, seed, **kwargs)
    rng = np.random.default_rng(seed)
    for n, k, batch, smode in shapes:
        bench.load(Job(rng, n, k, batch, smode, periodic=periodic, cv_extreme=cv_extreme))
    cycles = await bench.run()
    dut._log.info("%d bundles in %d cycles", bench.received, cycles)
    return bench


# SHAPES
@cocotb.test()
async def k128_rows3_batch1_row(dut):
    await run_jobs(dut, [(3, 128, 1, SCALE_ROW)])


@cocotb.test()
async def k129_rows2_batch3_group(dut):
    await run_jobs(dut, [(2, 129, 3, SCALE_GROUP)])


@cocotb.test()
async def k1000_rows3_batch3_row(dut):
    await run_jobs(dut, [(3, 1000, 3, SCALE_ROW)])


@cocotb.test()
async def k1000_rows256_batch1_group(dut):
    await run_jobs(dut, [(256, 1000, 1, SCALE_GROUP)])


@cocotb.test()
async def k2048_rows256_batch1_row(dut):
    await run_jobs(dut, [(256, 2048, 1, SCALE_ROW)])


@cocotb.test()
async def k2048_rows256_batch3_group(dut):
    await run_jobs(dut, [(256, 2048, 3, SCALE_GROUP)])


@cocotb.test()
async def k2048_rows1_batch3_tensor(dut):
    await run_jobs(dut, [(1, 2048, 3, SCALE_TENSOR)])


@cocotb.test()
async def rows_1_2_3_256_mixed(dut):
    await run_jobs(dut, [(1, 129, 1, SCALE_ROW), (2, 2048, 3, SCALE_ROW), (3, 128, 3, SCALE_GROUP),
                         (256, 384, 1, SCALE_ROW), (300, 900, 2, SCALE_ROW)], seed=3)


# FLOW CONTROL
@cocotb.test()
async def decoder_stalls(dut):
    await run_jobs(dut, [(40, 1000, 3, SCALE_ROW), (20, 2048, 1, SCALE_GROUP)], seed=5,
                   lr_stall=0.6, tc_stall=0.3)


@cocotb.test()
async def decoder_stalls_accumulate(dut):
    """Irregular entry in middle slices, where rows both read and write their words."""
    await run_jobs(dut, [(256, 1200, 1, SCALE_ROW), (64, 1536, 2, SCALE_TENSOR)], seed=23,
                   lr_stall=0.5)


@cocotb.test()
async def credit_starvation(dut):
    await run_jobs(dut, [(60, 1000, 3, SCALE_GROUP), (30, 128, 2, SCALE_ROW)], seed=7,
                   credit_delay=(30, 90))


@cocotb.test()
async def slow_tables(dut):
    await run_jobs(dut, [(10, 2048, 3, SCALE_ROW)], seed=9, tw_gap=0.5, table_delay=20)


@cocotb.test()
async def one_row_tile_many_slices(dut):
    """A one-row tile revisits its accumulator word in every slice."""
    await run_jobs(dut, [(1, 32768, 1, SCALE_ROW), (1, 8000, 2, SCALE_ROW)], seed=11,
                   credit_delay=(0, 1))


@cocotb.test()
async def one_row_tile_back_to_back(dut):
    """Passes of one row only a few cycles apart, so a read meets a pending write.

    The activations repeat every 4 * LANES elements, so every unpacked table
    is the same and the testbench pulses tdone without rewriting a bank. The table builder never
    does this, but it is the only way to bring two passes of one token close
    enough to exercise the accumulator interlock.
    """
    await run_jobs(dut, [(1, 32768, 1, SCALE_ROW), (2, 4000, 1, SCALE_ROW)], seed=29,
                   periodic=True, reuse_tables=True, credit_delay=(0, 1))


@cocotb.test()
async def decoder_ahead_into_filled_half(dut):
    """Model counterexample: the writer must not take a row for a half it has filled."""
    await run_jobs(dut, [(1, 3000, 3, SCALE_ROW), (2, 1000, 2, SCALE_GROUP)], seed=13,
                   table_delay=15)


@cocotb.test()
async def random_shapes(dut):
    rng = random.Random(17)
    shapes = []
    for _ in range(6):
        shapes.append((rng.choice([1, 2, 3, 4, 7, 8, 9, 17, 100, 257]),
                       rng.choice([128, 129, 200, 384, 385, 500, 768, 1000, 2048]),
                       rng.randint(1, 8), rng.choice([SCALE_TENSOR, SCALE_ROW, SCALE_GROUP])))
    dut._log.info("shapes %s", shapes)
    await run_jobs(dut, shapes, seed=17, lr_stall=0.2, credit_delay=(1, 20), tw_gap=0.1)


@cocotb.test()
async def flush_mid_job(dut):
    """A flush clears all control state, and the next job runs clean."""
    bench = await start(dut, seed=19)
    rng = np.random.default_rng(19)
    bench.load(Job(rng, 50, 1000, 2, SCALE_ROW))
    for _ in range(400):
        await bench.cycle_once()
    assert bench.received > 0, "no bundle before the flush"
    # The flush is driven while the clock is low.
    await FallingEdge(dut.clk)
    dut.prs_seq_flush.value = 1
    for name in ("prs_seq_tc_lut_valid", "prs_dec_lr_valid", "prs_tbl_tw_valid", "prs_tbl_tdone",
                 "prs_dq_credit", "prs_cor_cv_valid"):
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk)
    dut.prs_seq_flush.value = 0
    bench.reset_streams()
    bench.pass_count = 0
    for index in range(3):
        if index:
            await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.prs_lut_sp_valid.value) == 0
        assert int(dut.prs_lut_tc_ready.value) == (index > 0), "ready after the flush"
    bench.load(Job(rng, 5, 2048, 3, SCALE_ROW))
    await bench.run()


# CORRECTIONS (BUILD R)
# Each test also runs in build D, where no entry is driven and none is needed.
@cocotb.test()
async def corrections_per_group(dut):
    """Unpacked and packed per-group tiles, each third with its own entry."""
    await run_jobs(dut, [(7, 500, 2, SCALE_GROUP), (40, 128, 3, SCALE_GROUP),
                         (5, 129, 1, SCALE_GROUP)], seed=31)


@cocotb.test()
async def corrections_per_row(dut):
    """Row spans add all three entries of every slice, packed tails included."""
    await run_jobs(dut, [(9, 2000, 3, SCALE_ROW), (20, 300, 2, SCALE_TENSOR),
                         (257, 800, 1, SCALE_ROW)], seed=37)


@cocotb.test()
async def corrections_late(dut):
    """Entries arrive slowly and irregularly, so lane rows wait at entry."""
    await run_jobs(dut, [(12, 1000, 2, SCALE_ROW), (10, 500, 3, SCALE_GROUP),
                         (30, 128, 2, SCALE_ROW)], seed=41, cv_stall=0.7, cv_hold=3)


@cocotb.test()
async def corrections_after_pause(dut):
    """No entry for the first 2,000 cycles, then one a cycle, so the queue fills behind stalls."""
    bench = await run_jobs(dut, [(256, 768, 2, SCALE_ROW), (64, 900, 1, SCALE_GROUP)], seed=43,
                           credit_delay=(10, 40), lr_stall=0.3, cv_start=2000)
    if BUILD_R:
        assert bench.cv_refused > 0, "the entry queue never filled"


@cocotb.test()
async def corrections_full_range(dut):
    """Entries of one sign at the limit, so an 86-slice row span grows to near 2^33."""
    await run_jobs(dut, [(6, 32768, 1, SCALE_ROW), (6, 384, 2, SCALE_GROUP),
                         (3, 128, 1, SCALE_TENSOR)], seed=47, cv_extreme=True,
                   credit_delay=(0, 2))
