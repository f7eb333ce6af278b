"""Unit tests of the table builder."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from bench_clock import start_clock_in_reset
from tbl_model import JI_W, Job

LANES = int(os.environ.get("LANES", "96"))
BUILD_R = int(os.environ.get("BUILD_R", "0"))
QUARTERS = 96 // LANES
SPAD_BYTES = 65536
READ_LATENCY = 2
WORD_BYTES = 32
CLOCK_PS = 2000


# DRIVE POINT
# Inputs change at a random time after each rising edge, in the high phase or
# the low phase, as flop outputs and the logic after them would. The clock gate
# model is a latch, so a change on an edge would hide a race that silicon has.
def drive_delay(rng):
    """Picoseconds from the rising edge to the drive point, never on an edge."""
    delay = rng.randrange(1, CLOCK_PS - 1)
    return delay + 1 if delay >= CLOCK_PS // 2 else delay


def random_q(rng, k, zero_rate=0.1):
    values = []
    for _ in range(k):
        roll = rng.random()
        if roll < zero_rate:
            values.append(0)
        elif roll < zero_rate + 0.05:
            values.append(rng.choice((-127, 127)))
        else:
            values.append(rng.randint(-127, 127))
    return values


def region(job):
    """Bytes the activation unit reserves for a job, B * K rounded up to whole words."""
    return (job.batch * job.k + WORD_BYTES - 1) // WORD_BYTES * WORD_BYTES


def random_job(rng, k, batch, n):
    return Job(k, batch, n, [random_q(rng, k) for _ in range(batch)], packing=rng.randrange(3),
               smode=rng.randrange(3))


class Bench:
    """Cycle-based drivers in the roles of the sequencer, the activation unit and the array."""

    def __init__(self, dut, seed, tc_rate=0.8, token_delay=(0, 30), release_delay=(1, 30),
                 base=None):
        self.dut = dut
        self.rng = random.Random(seed)
        # A separate generator keeps the stimulus of a seed the same at any drive point
        self.drive_rng = random.Random(f"{cocotb.RANDOM_SEED} {seed}")
        self.tc_rate = tc_rate
        self.token_delay = token_delay
        self.release_delay = release_delay
        self.cycle = 0
        self.errors = []
        self.mem = bytearray(self.rng.randbytes(SPAD_BYTES))
        self.base = self.rng.randrange(SPAD_BYTES) if base is None else base
        self.reserved = 0  # bytes of every started job, freed ones included
        self.written = 0
        self.freed = 0
        self.queue = deque()  # jobs not started
        self.slots = [None, None]
        self.next_slot = 0
        self.records = [0, 0]
        self.bases = [0, 0]
        self.tokens = [0, 0]
        self.started = deque()  # started jobs, oldest first
        self.commands = deque()  # (job, tile) not yet accepted
        self.tc_valid = False
        self.tc_ready = False
        self.passes = deque()  # (job, tile, token, quarter) of accepted commands
        self.slices = deque()  # (job, tile, token) awaiting their last chunk
        self.chunks_seen = set()
        self.lanes_written = set()
        self.expected = None  # tables of the pass being written
        self.held = deque()  # release cycles of the tables the array holds
        self.reads = deque()  # (due cycle, address)
        self.flush_at = None
        self.flushed = []

    def fail(self, message):
        if len(self.errors) < 10:
            self.errors.append(f"cycle {self.cycle}: {message}")

    # INPUTS AT RESET
    def reset_inputs(self):
        dut = self.dut
        dut.prs_seq_job_info.value = 0
        dut.prs_seq_tc_tbl_valid.value = 0
        dut.prs_seq_tc_tbl.value = 0
        dut.prs_act_base.value = 0
        dut.prs_act_tokens.value = 0
        dut.prs_act_sp_rd_data.value = 0
        dut.prs_lut_trel.value = 0
        dut.prs_seq_flush.value = 0

    def add(self, job):
        self.queue.append(job)

    def busy(self):
        return bool(self.queue or self.started or self.commands or self.passes or self.held)

    # ONE CYCLE
    # Outputs are sampled once the rising edge has settled, and inputs are
    # driven later in the cycle.
    async def drive_point(self):
        await Timer(drive_delay(self.drive_rng), unit="ps")

    def sample(self):
        self.cycle += 1
        self.check_reads()
        self.check_table_writes()
        self.check_free()
        self.check_slices()
        self.tc_ready = bool(int(self.dut.prs_tbl_tc_ready.value))

    def drive(self):
        if self.flush_at == self.cycle:
            self.flush()
            return
        self.dut.prs_seq_flush.value = 0
        self.drive_jobs()
        self.drive_tokens()
        self.drive_command()
        self.drive_release()
        self.drive_read_data()

    # FLUSH
    # Every job in flight is dropped and the array and activation unit return
    # to their reset state, so the next job starts on two free banks. A held
    # tile command stays on the port in the flush cycle and is dropped after.
    def flush(self):
        dut = self.dut
        dut.prs_seq_flush.value = 1
        dut.prs_lut_trel.value = 0
        self.flushed.extend(self.started)
        self.started.clear()
        self.slots = [None, None]
        self.tokens = [0, 0]
        dut.prs_act_tokens.value = 0
        self.commands.clear()
        self.tc_valid = False
        self.passes.clear()
        self.slices.clear()
        self.chunks_seen = set()
        self.lanes_written = set()
        self.expected = None
        self.held.clear()
        self.reads.clear()
        self.base = (self.base + self.reserved) % SPAD_BYTES
        self.reserved = self.written = self.freed = 0
        self.flush_at = None

    def job_at(self, address):
        """The started job and token whose bytes hold this address, if any."""
        for job in self.started:
            offset = (address - job.base) % SPAD_BYTES
            if offset < job.batch * job.k:
                return job, offset // job.k
        return None, None

    def check_reads(self):
        dut = self.dut
        if not int(dut.prs_tbl_sp_rd_valid.value):
            return
        address = int(dut.prs_tbl_sp_rd_addr.value)
        job, token = self.job_at(address)
        if job is not None and token >= self.tokens[job.slot]:
            self.fail(f"read at {address:#06x} of token {token}, only {self.tokens[job.slot]} written")
        self.reads.append((self.cycle + READ_LATENCY, address))

    def check_free(self):
        dut = self.dut
        if not int(dut.prs_tbl_free_valid.value):
            return
        count = int(dut.prs_tbl_free_bytes.value)
        if count == 0 or self.freed + count > self.written:
            self.fail(f"free of {count} bytes with {self.written - self.freed} written and held")
            return
        if self.started and count != region(self.started[0]):
            self.fail(f"free of {count} bytes for job {self.started[0].name}, whose region is "
                      f"{region(self.started[0])} bytes")
        # Freed bytes are reused at once, so a later read of them sees other data.
        start = self.base + self.freed
        junk = self.rng.randbytes(count)
        for offset in range(count):
            self.mem[(start + offset) % SPAD_BYTES] = junk[offset]
        self.freed += count
        while self.started:
            job = self.started[0]
            if self.freed < job.start + region(job):
                break
            if job.passes_left:
                self.fail(f"job {job.name} freed with {job.passes_left} passes left")
            self.started.popleft()
            self.slots[job.slot] = None

    def check_table_writes(self):
        dut = self.dut
        if int(dut.prs_tbl_tdone.value) and not int(dut.prs_tbl_tw_valid.value):
            self.fail("tdone without a table write")
        if not int(dut.prs_tbl_tw_valid.value):
            return
        if not self.passes:
            self.fail("table write with no pass due")
            return
        job, tile, token, quarter = self.passes[0]
        lane = int(dut.prs_tbl_tw_lane.value)
        rep = int(dut.prs_tbl_tw_rep.value)
        data = int(dut.prs_tbl_tw_data.value)
        # The bank is not on the ports, and its order is checked by the bound
        # checker. The array has two banks, so it must not hold two tables.
        if len(self.held) == 2:
            self.fail("table write while the array holds both banks")
        if rep and LANES != 96:
            self.fail("rep set with 24 lanes")
        lanes = [lane, lane + 32, lane + 64] if rep else [lane]
        if self.expected is None:
            self.expected = tile.table(token, quarter, LANES)
        expected = self.expected
        for target in lanes:
            if target >= LANES:
                self.fail(f"write to lane {target} of {LANES}")
            elif data != expected[target]:
                self.fail(f"job {job.name} tile ({tile.rb}, {tile.slice}) token {token} quarter {quarter} "
                          f"lane {target}: table {data:#x}, expected {expected[target]:#x}")
            self.lanes_written.add(target)
        if int(dut.prs_tbl_tdone.value):
            missing = set(range(LANES)) - self.lanes_written
            if missing:
                self.fail(f"tdone with lanes {sorted(missing)[:8]} not written")
            self.lanes_written = set()
            self.expected = None
            self.passes.popleft()
            job.passes_left -= 1
            self.held.append(self.cycle + self.rng.randint(*self.release_delay))

    def check_slices(self):
        dut = self.dut
        if BUILD_R == 0 or not int(dut.prs_tbl_qs_valid.value):
            return
        if not self.slices:
            self.fail("slice chunk with no pass due")
            return
        job, tile, token = self.slices[0]
        chunk = int(dut.prs_tbl_qs_chunk.value)
        data = int(dut.prs_tbl_qs_data.value)
        if data != tile.chunk(token, chunk):
            self.fail(f"job {job.name} tile ({tile.rb}, {tile.slice}) token {token} chunk {chunk}: "
                      f"{data:#x}, expected {tile.chunk(token, chunk):#x}")
        self.chunks_seen.add(chunk)
        if int(dut.prs_tbl_qs_last.value):
            missing = tile.chunks_needed() - self.chunks_seen
            if missing:
                self.fail(f"last chunk with chunks {sorted(missing)} not sent")
            self.chunks_seen = set()
            self.slices.popleft()

    # SEQUENCER AND ACTIVATION UNIT
    # A job takes the next slot once that slot's last job has freed its bytes.
    def drive_jobs(self):
        if not self.queue or self.slots[self.next_slot] is not None:
            return
        job = self.queue.popleft()
        job.slot = self.next_slot
        self.next_slot ^= 1
        self.slots[job.slot] = job
        job.start = self.reserved
        job.base = (self.base + self.reserved) % SPAD_BYTES
        self.reserved += region(job)
        job.token_due = self.cycle + self.rng.randint(*self.token_delay)
        job.passes_left = len(job.tiles) * job.batch * QUARTERS
        self.records[job.slot] = job.record()
        self.bases[job.slot] = job.base
        self.tokens[job.slot] = 0
        self.started.append(job)
        for tile in job.tiles:
            self.commands.append((job, tile))
        dut = self.dut
        dut.prs_seq_job_info.value = self.records[0] | (self.records[1] << JI_W)
        dut.prs_act_base.value = self.bases[0] | (self.bases[1] << 16)
        dut.prs_act_tokens.value = self.tokens[0] | (self.tokens[1] << 4)

    def drive_tokens(self):
        for job in self.started:
            written = self.tokens[job.slot]
            if written == job.batch:
                continue
            if self.cycle < job.token_due or job.start + (written + 1) * job.k - self.freed > SPAD_BYTES:
                return
            data = job.token_bytes(written)
            for offset, value in enumerate(data):
                self.mem[(job.base + written * job.k + offset) % SPAD_BYTES] = value
            self.written += job.k
            if written + 1 == job.batch:
                self.written += region(job) - job.batch * job.k
            self.tokens[job.slot] = written + 1
            job.token_due = self.cycle + self.rng.randint(*self.token_delay)
            self.dut.prs_act_tokens.value = self.tokens[0] | (self.tokens[1] << 4)
            return

    def drive_command(self):
        dut = self.dut
        if self.tc_valid or (self.commands and self.rng.random() < self.tc_rate):
            self.tc_valid = True
            job, tile = self.commands[0]
            dut.prs_seq_tc_tbl.value = tile.command(job.slot)
            dut.prs_seq_tc_tbl_valid.value = 1
        else:
            dut.prs_seq_tc_tbl_valid.value = 0
            dut.prs_seq_tc_tbl.value = self.rng.getrandbits(102)

        # accepted at the coming edge
        if self.tc_valid and self.tc_ready:
            job, tile = self.commands.popleft()
            for token in range(job.batch):
                for quarter in range(QUARTERS):
                    self.passes.append((job, tile, token, quarter))
                self.slices.append((job, tile, token))
            self.tc_valid = False

    # ARRAY
    # Banks come back in the order they were completed.
    def drive_release(self):
        dut = self.dut
        if self.held and self.held[0] <= self.cycle:
            self.held.popleft()
            dut.prs_lut_trel.value = 1
            if self.held:
                self.held[0] = max(self.held[0], self.cycle + 1)
        else:
            dut.prs_lut_trel.value = 0

    def drive_read_data(self):
        dut = self.dut
        if self.reads and self.reads[0][0] == self.cycle:
            _, address = self.reads.popleft()
            data = bytes(self.mem[(address + offset) % SPAD_BYTES] for offset in range(32))
            dut.prs_act_sp_rd_data.value = int.from_bytes(data, "little")
        else:
            dut.prs_act_sp_rd_data.value = self.rng.getrandbits(256)


async def start(dut, seed, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    dut._log.info("drive points from random seed %d and test seed %d", cocotb.RANDOM_SEED, seed)

    start_clock_in_reset(dut, 2, "ns")
    bench.reset_inputs()
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    await bench.drive_point()
    dut.rst_n.value = 1
    return bench


async def run(bench, jobs, max_cycles):
    for index, job in enumerate(jobs):
        job.name = index
        bench.add(job)
    while bench.busy():
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
        bench.sample()
        if bench.errors:
            break
        await bench.drive_point()
        bench.drive()
        if bench.cycle > max_cycles:
            bench.fail(f"watchdog: {len(bench.passes)} passes and {len(bench.commands)} commands left")
            break
    assert not bench.errors, "\n".join(bench.errors)
    if BUILD_R and bench.slices:
        raise AssertionError(f"{len(bench.slices)} slices without their last chunk")
    finished = [job for job in jobs if job not in bench.flushed]
    left = [job.name for job in finished if job.passes_left]
    assert not left, f"jobs {left} ended with passes left"
    assert bench.freed == bench.written == bench.reserved, \
        f"{bench.freed} bytes freed, {bench.written} written and {bench.reserved} reserved"


# TESTS
@cocotb.test()
async def test_packed_and_unpacked(dut):
    """K at slice ends and odd lengths, so tiles are packed, unpacked and partly padded."""
    bench = await start(dut, 1)
    rng = random.Random(11)
    jobs = [random_job(rng, k, rng.randint(1, 3), rng.choice((1, 40)))
            for k in (128, 129, 131, 384, 385, 511, 512, 513, 767, 1000)]
    await run(bench, jobs, 60_000)


@cocotb.test()
async def test_batches(dut):
    """Batch 1 to 8 with row blocks of two or three slices."""
    bench = await start(dut, 2)
    rng = random.Random(12)
    jobs = [random_job(rng, rng.choice((700, 1152)), batch, rng.choice((100, 300)))
            for batch in range(1, 9)]
    await run(bench, jobs, 150_000)


@cocotb.test()
async def test_scratchpad_wrap(dut):
    """Jobs of up to the whole scratchpad, so regions wrap and the next job waits for space."""
    bench = await start(dut, 3, base=SPAD_BYTES - 1000, token_delay=(0, 5))
    rng = random.Random(13)
    jobs = [random_job(rng, 8192, 8, 1), random_job(rng, 129, 2, 1),
            random_job(rng, 4100, 4, 1), random_job(rng, 200, 3, 1)]
    await run(bench, jobs, 150_000)


@cocotb.test()
async def test_slow_release(dut):
    """The array holds both banks for long and tokens arrive late."""
    bench = await start(dut, 4, tc_rate=0.3, token_delay=(50, 400), release_delay=(60, 300))
    rng = random.Random(14)
    jobs = [random_job(rng, rng.choice((128, 300, 800)), rng.randint(1, 4), 260) for _ in range(4)]
    await run(bench, jobs, 250_000)


@cocotb.test()
async def test_flush_mid_job(dut):
    """A flush in the middle of a job, then jobs that must run as from reset."""
    bench = await start(dut, 5)
    rng = random.Random(15)
    for offset in (40, 333, 1200):
        before = len(bench.flushed)
        bench.flush_at = bench.cycle + offset
        await run(bench, [random_job(rng, 1000, 3, 300), random_job(rng, 200, 2, 1)], 100_000)
        assert len(bench.flushed) > before, "the flush came after the jobs had finished"
        await run(bench, [random_job(rng, 700, 2, 40), random_job(rng, 128, 1, 1)], 100_000)
