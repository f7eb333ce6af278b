import os
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge, Timer

from bench_clock import start_clock_in_reset
from act_model import ERR_X_NONFINITE, ERR_X_READ, first_error, quantize_token

JI_W = 309
JI_BATCH = 0
JI_K = 21
JI_X_ADDR = 117
JI_X_STRIDE = 157
SPAD_BYTES = 65536
LANES = int(os.environ.get("LANES", "96"))
RESP_SLVERR = 2
CLOCK_PS = 2000


# DRIVE POINT
# Inputs change at a random time after each rising edge, in the high phase or
# the low phase, as flop outputs and the logic after them would. The clock gate
# model is a latch, so a change on an edge would hide a race that silicon has.
def drive_delay(rng):
    """Picoseconds from the rising edge to the drive point, never on an edge."""
    delay = rng.randrange(1, CLOCK_PS - 1)
    return delay + 1 if delay >= CLOCK_PS // 2 else delay


def random_bf16(rng, exp_low=100, exp_high=140, zero_rate=0.02):
    if rng.random() < zero_rate:
        return rng.choice([0x0000, 0x8000, rng.randrange(1, 0x80), 0x8000 | rng.randrange(1, 0x80)])
    return (rng.getrandbits(1) << 15) | (rng.randint(exp_low, exp_high) << 7) | rng.getrandbits(7)


def random_token(rng, k, **kwargs):
    return [random_bf16(rng, **kwargs) for _ in range(k)]


class Job:
    """One activation job with its memory layout and expected results."""

    def __init__(self, tokens, x_addr, stride=None, slverr=()):
        self.tokens = tokens
        self.batch = len(tokens)
        self.k = len(tokens[0])
        self.beats = (2 * self.k + 63) // 64
        self.x_addr = x_addr
        self.stride = stride if stride is not None else self.beats * 64
        self.slverr = set(slverr)
        self.error = first_error(tokens, x_addr, self.stride, self.k, self.slverr)
        self.expect = None if self.error else [quantize_token(token) for token in tokens]
        self.slot = None
        self.base = None
        self.status = None
        self.read_token = 0
        self.read_offset = 0
        self.reads_open = 0
        self.accept_cycle = None
        self.hold_for = None  # job whose tokens must all be written before this job is read

    def record(self):
        value = self.batch << JI_BATCH
        value |= self.k << JI_K
        value |= self.x_addr << JI_X_ADDR
        value |= self.stride << JI_X_STRIDE
        return value

    def expected_status(self):
        return self.error if self.error else (0, 0)


class Env:
    """Sequencer, memory and table-builder models around the unit, one step per cycle."""

    def __init__(self, dut, seed, latency=(6, 40), r_gap=0.0, ar_stall=0.0, read_rate=0.7,
                 noise_rate=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        # A separate generator keeps the stimulus of a seed the same at any drive point
        self.drive_rng = random.Random(cocotb.RANDOM_SEED)
        self.latency = latency
        self.r_gap = r_gap
        self.ar_stall = ar_stall
        self.read_rate = read_rate
        self.noise_rate = noise_rate
        self.mem = {}
        self.slverr = set()
        self.slverr_second = set()
        self.beat_reads = {}
        self.queue = deque()
        self.active = []
        self.slots = [None, None]
        self.next_slot = 0
        self.records = [0, 0]
        self.cmd_job = None
        self.bursts = deque()
        self.reads = deque()
        self.flush_state = None
        self.flush_job = None
        self.failures = []
        self.finished = []
        self.cycle = 0
        self.bytes_checked = 0
        self.r_beats = 0
        self.r_first = None
        self.r_last = None

    # MEMORY
    def place(self, job):
        for token, values in enumerate(job.tokens):
            base = job.x_addr + token * job.stride
            padded = list(values) + [self.rng.choice([0x7F80, 0xFFC1, 0x3F80])
                                     for _ in range(job.beats * 32 - job.k)]
            for beat in range(job.beats):
                data = bytearray()
                for value in padded[32 * beat:32 * beat + 32]:
                    data += value.to_bytes(2, "little")
                self.mem[base + 64 * beat] = bytes(data)
        self.slverr |= job.slverr

    def add(self, job):
        self.place(job)
        self.queue.append(job)

    def fail(self, message):
        if len(self.failures) < 20:
            self.dut._log.error(message)
        self.failures.append(message)

    # DRIVE DEFAULTS
    def reset_inputs(self):
        dut = self.dut
        dut.prs_seq_job_info.value = 0
        dut.prs_seq_act_valid.value = 0
        dut.prs_seq_act_slot.value = 0
        dut.prs_seq_act_ar_ready.value = 0
        dut.prs_seq_act_r_valid.value = 0
        dut.prs_seq_act_r_data.value = 0
        dut.prs_seq_act_r_resp.value = 0
        dut.prs_seq_act_r_last.value = 0
        dut.prs_tbl_sp_rd_valid.value = 0
        dut.prs_tbl_sp_rd_addr.value = 0
        dut.prs_tbl_free_valid.value = 0
        dut.prs_tbl_free_bytes.value = 0
        dut.prs_seq_flush_req.value = 0
        dut.prs_seq_flush.value = 0

    def tokens_of(self, slot):
        return (int(self.dut.prs_act_tokens.value) >> (4 * slot)) & 0xF

    def written(self, job):
        return (job in self.active and self.cycle > job.accept_cycle
                and self.tokens_of(job.slot) == job.batch)

    # ONE CYCLE
    # Everything is sampled and driven at the drive point, so a handshake
    # happens at the next rising edge exactly when both sides show it here.
    # The step reads every output before its writes take effect.
    async def drive_point(self):
        await RisingEdge(self.dut.clk)
        await Timer(drive_delay(self.drive_rng), unit="ps")

    def step(self):
        dut = self.dut
        self.cycle += 1

        # status pulses
        if int(dut.prs_act_st_valid.value):
            slot = int(dut.prs_act_st_slot.value)
            code = int(dut.prs_act_st_code.value)
            loc = int(dut.prs_act_st_loc.value)
            job = self.slots[slot]
            if job is None:
                self.fail(f"status for empty slot {slot}")
            elif job.status is not None:
                self.fail(f"second status for slot {slot}")
            else:
                job.status = (code, loc)
                if job.status != job.expected_status():
                    self.fail(f"status {code:#x}@{loc:#x}, expected "
                              f"{job.expected_status()[0]:#x}@{job.expected_status()[1]:#x}")
                if code != 0 and self.flush_state is None:
                    self.flush_state = "wait"
                    self.flush_job = job

        # scratchpad reads due now
        while self.reads and self.reads[0][0] == self.cycle:
            _, job, token, offset, length = self.reads.popleft()
            data = int(dut.prs_act_sp_rd_data.value)
            expect = job.expect[token][0][offset:offset + length]
            self.bytes_checked += len(expect)
            for index, q in enumerate(expect):
                seen = (data >> (8 * index)) & 0xFF
                if seen != (q & 0xFF):
                    self.fail(f"q mismatch job k={job.k} token {token} byte {offset + index}: "
                              f"{seen:#04x} != {q & 0xFF:#04x} (base {job.base:#x}, seen "
                              f"{data.to_bytes(32, 'little').hex()}, expected "
                              f"{bytes(v & 0xFF for v in expect).hex()})")
                    break
            job.reads_open -= 1

        self.drive_flush()
        self.drive_command()
        self.drive_memory()
        self.drive_table_reads()
        self.retire()

    def drive_flush(self):
        dut = self.dut
        dut.prs_seq_flush.value = 0
        if self.flush_state == "wait":
            earlier = self.active[:self.active.index(self.flush_job)]
            if not earlier:
                self.flush_state = "request"
                dut.prs_seq_flush_req.value = 1
        elif self.flush_state == "request":
            if int(dut.prs_act_idle.value):
                if self.bursts:
                    self.fail("idle with bursts outstanding")
                dut.prs_seq_flush.value = 1
                self.flush_state = "pulse"
        elif self.flush_state == "pulse":
            dut.prs_seq_flush_req.value = 0
            for job in self.active:
                if job is not self.flush_job and job.status is None:
                    self.queue.appendleft(job)
                    job.status = None
            self.finished.append(self.flush_job)
            self.active = []
            self.slots = [None, None]
            self.reads.clear()
            self.flush_state = None
            self.flush_job = None

    def drive_command(self):
        dut = self.dut
        if self.cmd_job is None and self.queue and self.flush_state is None:
            slot = self.next_slot
            if self.slots[slot] is None:
                job = self.queue.popleft()
                job.slot = slot
                job.status = None
                job.read_token = 0
                job.read_offset = 0
                self.records[slot] = job.record()
                dut.prs_seq_job_info.value = self.records[0] | (self.records[1] << JI_W)
                self.cmd_job = job
        if self.cmd_job is not None:
            dut.prs_seq_act_valid.value = 1
            dut.prs_seq_act_slot.value = self.cmd_job.slot
            if int(dut.prs_act_cmd_ready.value):
                job = self.cmd_job
                self.slots[job.slot] = job
                self.active.append(job)
                job.base = None
                job.accept_cycle = self.cycle
                self.next_slot ^= 1
                self.cmd_job = None
        else:
            dut.prs_seq_act_valid.value = 0

    def drive_memory(self):
        dut = self.dut
        ready = self.rng.random() >= self.ar_stall
        dut.prs_seq_act_ar_ready.value = int(ready)
        if ready and int(dut.prs_act_ar_valid.value):
            addr = int(dut.prs_act_ar_addr.value)
            length = int(dut.prs_act_ar_len.value) + 1
            due = self.cycle + self.rng.randint(*self.latency)
            if self.bursts:
                due = max(due, self.bursts[-1][0])
            self.bursts.append([due, addr, length])
        if self.bursts and self.bursts[0][0] <= self.cycle and self.rng.random() >= self.r_gap:
            burst = self.bursts[0]
            addr = burst[1]
            data = self.mem.get(addr, bytes(64))
            dut.prs_seq_act_r_valid.value = 1
            self.r_beats += 1
            self.r_last = self.cycle
            if self.r_first is None:
                self.r_first = self.cycle
            dut.prs_seq_act_r_data.value = int.from_bytes(data, "little")
            reads = self.beat_reads.get(addr, 0) + 1
            self.beat_reads[addr] = reads
            error = addr in self.slverr or (addr in self.slverr_second and reads == 2)
            dut.prs_seq_act_r_resp.value = RESP_SLVERR if error else 0
            dut.prs_seq_act_r_last.value = int(burst[2] == 1)
            burst[1] += 64
            burst[2] -= 1
            if burst[2] == 0:
                self.bursts.popleft()
        else:
            dut.prs_seq_act_r_valid.value = 0

    def drive_table_reads(self):
        dut = self.dut
        dut.prs_tbl_sp_rd_valid.value = 0
        if self.flush_state in ("request", "pulse"):
            return
        target = None
        if self.rng.random() < self.read_rate:
            for job in self.active:
                if job.error or job.read_token >= job.batch:
                    continue
                # the count is cleared at the accepting edge, one cycle on
                if job.accept_cycle == self.cycle:
                    break
                if job.hold_for is not None and not self.written(job.hold_for):
                    break
                if self.tokens_of(job.slot) > job.read_token:
                    target = job
                break
        if target is not None:
            job = target
            if job.base is None:
                job.base = (int(dut.prs_act_base.value) >> (16 * job.slot)) & 0xFFFF
                if job.base % 32:
                    self.fail(f"job k={job.k} batch={job.batch} placed at {job.base:#x}, not on a word")
            addr = (job.base + job.read_token * job.k + job.read_offset) % SPAD_BYTES
            length = min(32, job.k - job.read_offset)
            dut.prs_tbl_sp_rd_valid.value = 1
            dut.prs_tbl_sp_rd_addr.value = addr
            self.reads.append((self.cycle + 2, job, job.read_token, job.read_offset, length))
            job.reads_open += 1
            job.read_offset += 32
            if job.read_offset >= job.k:
                job.read_offset = 0
                job.read_token += 1
        elif self.rng.random() < self.noise_rate:
            dut.prs_tbl_sp_rd_valid.value = 1
            dut.prs_tbl_sp_rd_addr.value = self.rng.randrange(SPAD_BYTES)

    def retire(self):
        dut = self.dut
        dut.prs_tbl_free_valid.value = 0
        if not self.active or self.flush_state in ("request", "pulse"):
            return
        job = self.active[0]
        if job.error or job.status is None or job.read_token < job.batch or job.reads_open:
            return
        absmax = int(dut.prs_act_absmax.value)
        tsum = int(dut.prs_act_tsum.value)
        for token in range(job.batch):
            index = job.slot * 8 + token
            seen_absmax = (absmax >> (16 * index)) & 0xFFFF
            seen_tsum = (tsum >> (24 * index)) & 0xFFFFFF
            _, expect_absmax, expect_sum = job.expect[token]
            if seen_absmax != expect_absmax:
                self.fail(f"absmax token {token}: {seen_absmax:#06x} != {expect_absmax:#06x}")
            if seen_tsum != expect_sum & 0xFFFFFF:
                self.fail(f"tsum token {token}: {seen_tsum:#x} != {expect_sum & 0xFFFFFF:#x}")
        # a job's region is rounded up to whole scratchpad words
        dut.prs_tbl_free_valid.value = 1
        dut.prs_tbl_free_bytes.value = (job.batch * job.k + 31) // 32 * 32
        self.active.pop(0)
        self.slots[job.slot] = None
        self.finished.append(job)

    def busy(self):
        return bool(self.queue or self.active or self.cmd_job or self.flush_state or self.bursts)


async def start(dut, seed, **kwargs):
    env = Env(dut, seed, **kwargs)
    dut._log.info("drive points from seed %d, stimulus from seed %d", cocotb.RANDOM_SEED, seed)

    start_clock_in_reset(dut, CLOCK_PS, "ps")
    env.reset_inputs()
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    await Timer(drive_delay(env.drive_rng), unit="ps")
    dut.rst_n.value = 1
    return env


async def run(env, jobs, max_cycles=60_000):
    for job in jobs:
        env.add(job)
    limit = env.cycle + max_cycles
    while env.busy():
        await env.drive_point()
        env.step()
        if env.cycle > limit:
            env.fail(f"watchdog: {len(env.queue)} queued, {len(env.active)} active")
            break
    for _ in range(8):
        await env.drive_point()
        env.step()
    if not int(env.dut.prs_act_idle.value):
        env.fail("unit not idle at the end")
    for job in jobs:
        if job.status is None:
            env.fail(f"job k={job.k} batch={job.batch} got no status")
    env.dut._log.info(f"{len(env.finished)} jobs, {env.bytes_checked} q bytes checked, "
                      f"{env.cycle} cycles")
    assert not env.failures, f"{len(env.failures)} failures, first: {env.failures[0]}"
    expected_bytes = sum(job.batch * job.k for job in jobs if not job.error)
    assert env.bytes_checked == expected_bytes, f"{env.bytes_checked} of {expected_bytes} q bytes read"


def address(rng, page_end=False):
    base = 0x40_0000_0000 // 2 + rng.randrange(1 << 16) * 4096
    if page_end:
        return base + 4096 - 64 * rng.randint(1, 20)
    return base + 64 * rng.randrange(64)


# TESTS
@cocotb.test()
async def test_tie_case(dut):
    """absmax = 1.0078125 with x = absmax/2, whose exact product lies just below 63.5."""
    env = await start(dut, 1)
    rng = random.Random(1)
    absmax = 0x3F81
    half = 0x3F01
    token = [half] * 128
    token[5] = absmax
    token[6] = half | 0x8000
    token[7] = absmax | 0x8000
    other = [rng.choice([half, half | 0x8000, 0x3E81, 0x3F00]) for _ in range(127)] + [absmax]
    jobs = [Job([token, other], address(rng))]
    assert jobs[0].expect[0][0][0] == 63, "model: tie case must round down to 63"
    await run(env, jobs)


@cocotb.test()
async def test_absmax_range(dut):
    """absmax from 2^-126 to 2^-119 over all 128 mantissas, eight tokens a job."""
    env = await start(dut, 2)
    rng = random.Random(2)
    jobs = []
    tokens = []
    for exponent in range(1, 9):
        for mantissa in range(128):
            top = (exponent << 7) | mantissa
            token = []
            for _ in range(128):
                value = rng.randrange(0, top + 1)
                token.append((rng.getrandbits(1) << 15) | value)
            token[rng.randrange(128)] = (rng.getrandbits(1) << 15) | top
            tokens.append(token)
            if len(tokens) == 8:
                jobs.append(Job(tokens, address(rng)))
                tokens = []
    await run(env, jobs)


@cocotb.test()
async def test_k_values(dut):
    """Random tokens at K = 128, 129, 1,000, 2,048 and 32,768."""
    env = await start(dut, 3)
    rng = random.Random(3)
    jobs = []
    for k in (128, 129, 1000, 2048, 32768):
        jobs.append(Job([random_token(rng, k)], address(rng)))
    jobs.append(Job([random_token(rng, 32768) for _ in range(2)], address(rng, True)))
    await run(env, jobs)


@cocotb.test()
async def test_batches(dut):
    """Batch 1, 3 and 8 with strides above the token length and pages crossed."""
    env = await start(dut, 4)
    rng = random.Random(4)
    jobs = []
    for batch, k in ((1, 1000), (3, 777), (8, 2048), (8, 130), (3, 8192)):
        beats = (2 * k + 63) // 64
        stride = 64 * (beats + rng.randint(0, 70))
        jobs.append(Job([random_token(rng, k) for _ in range(batch)], address(rng, True),
                        stride))
    await run(env, jobs)


@cocotb.test()
async def test_zero_and_subnormal(dut):
    """An all-zero token, an all-subnormal token and subnormals mixed into normal values."""
    env = await start(dut, 5)
    rng = random.Random(5)
    zero = [rng.choice([0x0000, 0x8000]) for _ in range(300)]
    subnormal = [rng.choice([0x0000, 0x8000]) | rng.randrange(0x80) for _ in range(300)]
    mixed = [rng.choice([rng.randrange(0x80), 0x8000 | rng.randrange(0x80),
                         random_bf16(rng, 1, 3, 0)]) for _ in range(300)]
    tiny = [random_bf16(rng, 1, 1, 0.3) for _ in range(300)]
    jobs = [Job([zero, subnormal, mixed, tiny], address(rng))]
    assert jobs[0].expect[0][1] == 0 and jobs[0].expect[1][1] == 0
    await run(env, jobs)


@cocotb.test()
async def test_nonfinite(dut):
    """NaN and infinity at several positions, and NaN past K, which must be ignored."""
    env = await start(dut, 6)
    rng = random.Random(6)
    cases = [(0, [0], 0x7F80), (0, [999], 0xFF80), (2, [517, 518], 0x7FC0),
             (1, [32, 33], 0xFFFF), (1, [94, 95], 0x7F80), (0, [140, 153], 0xFF80),
             (2, [203, 216, 222], 0x7F81)]
    jobs = []
    for token_index, positions, pattern in cases:
        tokens = [random_token(rng, 1000) for _ in range(3)]
        for position in positions:
            tokens[token_index][position] = pattern
        jobs.append(Job(tokens, address(rng)))
        jobs.append(Job([random_token(rng, 200)], address(rng)))
    for job in jobs[::2]:
        assert job.error and job.error[0] == ERR_X_NONFINITE
    await run(env, jobs)


@cocotb.test()
async def test_slverr(dut):
    """SLVERR on one beat, with a later NaN that must not be reported first."""
    env = await start(dut, 7)
    rng = random.Random(7)
    tokens = [random_token(rng, 2048) for _ in range(4)]
    x_addr = address(rng)
    stride = 4096
    bad_beat = x_addr + 2 * stride + 64 * 17
    tokens[2][40 * 32 + 3] = 0x7F80
    jobs = [Job([random_token(rng, 640) for _ in range(2)], address(rng)),
            Job(tokens, x_addr, stride, slverr=[bad_beat]),
            Job([random_token(rng, 640)], address(rng))]
    assert jobs[1].error == (ERR_X_READ, bad_beat)
    await run(env, jobs)


@cocotb.test()
async def test_ring_wrap(dut):
    """Jobs that wrap the 64 KiB ring several times at odd alignments."""
    env = await start(dut, 8)
    rng = random.Random(8)
    jobs = []
    total = 0
    while total < 4 * SPAD_BYTES:
        batch = rng.randint(1, 8)
        k = rng.randint(128, min(8192, SPAD_BYTES // batch))
        jobs.append(Job([random_token(rng, k) for _ in range(batch)], address(rng)))
        total += batch * k
    await run(env, jobs)


@cocotb.test()
async def test_backpressure(dut):
    """AR stalls, R gaps, long latency and heavy scratchpad read traffic."""
    env = await start(dut, 9, latency=(30, 180), r_gap=0.4, ar_stall=0.5, read_rate=0.9,
                      noise_rate=0.9)
    rng = random.Random(9)
    jobs = []
    for _ in range(10):
        batch = rng.randint(1, 8)
        k = rng.randint(128, 3000)
        jobs.append(Job([random_token(rng, k) for _ in range(batch)], address(rng, True)))
    await run(env, jobs)


@cocotb.test()
async def test_throughput(dut):
    """Both passes at a fixed 100-cycle read latency, one beat per cycle with 96 lanes.

    With 24 lanes eight values are quantized per cycle, so the quantize pass
    takes four cycles a beat. Buffer writes of arriving beats then take the
    reads the quantizer needs, so a quarter of margin is allowed on top.
    """
    env = await start(dut, 10, latency=(100, 100), read_rate=1.0, noise_rate=0.0)
    rng = random.Random(10)
    jobs = [Job([random_token(rng, 32768) for _ in range(2)], address(rng))]
    await run(env, jobs)
    span = env.r_last - env.r_first + 1
    dut._log.info(f"{env.r_beats} R beats in {span} cycles")
    assert env.r_beats == 2 * 2 * 1024
    if LANES == 96:
        assert span <= env.r_beats + 16, f"R channel idle for {span - env.r_beats} cycles"
    else:
        bound = 1024 + 5 * 2 * 1024 + 200
        assert span <= bound, f"{span} cycles for both passes, bound {bound}"


@cocotb.test()
async def test_slverr_second_pass(dut):
    """SLVERR only on the quantize pass of a beat, so the absmax pass saw good data."""
    env = await start(dut, 11)
    rng = random.Random(11)
    tokens = [random_token(rng, 1500) for _ in range(3)]
    x_addr = address(rng)
    job = Job(tokens, x_addr)
    bad_beat = x_addr + job.stride + 64 * 30
    job.error = (ERR_X_READ, bad_beat)
    env.slverr_second.add(bad_beat)
    await run(env, [Job([random_token(rng, 256)], address(rng)), job,
                    Job([random_token(rng, 256)], address(rng))])


@cocotb.test()
async def test_job_end_word(dut):
    """A job of B * K = 65,536 behind one that ended inside a word, read only once it is all written.

    The array reads a job's first token again for every later tile, so the
    bytes must still hold after the job's last word is written.
    """
    env = await start(dut, 12)
    rng = random.Random(12)
    full = Job([random_token(rng, 32768) for _ in range(2)], address(rng))
    full.hold_for = full
    await run(env, [Job([random_token(rng, 144)], address(rng)), full])


@cocotb.test()
async def test_ring_exactly_full(dut):
    """Two jobs whose B * K sum to 65,536 behind one that ended inside a word.

    The older job is read only after the younger one is written, whose last
    word lands next to the older job's first bytes.
    """
    env = await start(dut, 13)
    rng = random.Random(13)
    older = Job([random_token(rng, 224)], address(rng))
    younger = Job([random_token(rng, 8164) for _ in range(8)], address(rng))
    older.hold_for = younger
    await run(env, [Job([random_token(rng, 144)], address(rng)), older, younger])
