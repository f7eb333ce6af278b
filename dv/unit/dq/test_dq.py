import math
import os
import random
import sys
from fractions import Fraction

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, os.path.dirname(__file__))
from bench_clock import start_clock_in_reset  # noqa: E402
import dq_model as model  # noqa: E402

# FIELD POSITIONS (prs_cmd.vh)
JI = {"BATCH": 0, "N": 4, "K": 21, "PACK": 37, "SMODE": 39, "FLAGS": 41, "W_ADDR": 45,
      "W_LEN": 85, "X_ADDR": 117, "X_STRIDE": 157, "Y_ADDR": 189, "Y_STRIDE": 229,
      "TAG": 261, "INDEX": 293}
JI_W = 309
TC = {"SLOT": 0, "RB": 1, "ROWS": 9, "SLICE": 18, "K0": 25, "KW": 40, "GROUPS": 49,
      "PACKED": 56, "LROWS": 57, "PACK": 66, "SMODE": 68, "BATCH": 70, "RB_FIRST": 74,
      "RB_LAST": 75, "JOB_FIRST": 76, "JOB_LAST": 77, "MS_BEATS": 78, "MO_BEATS": 83,
      "MR_BEATS": 87, "WT_BEATS": 93}
TENSOR, ROW, GROUP = 0, 1, 2
CREDITS = 16
BUILD_R = int(os.environ.get("BUILD_R", "0"))
LANES = int(os.environ.get("LANES", "96"))
SPANS = 1 if LANES < 96 else 3  # spans the datapath takes per cycle
QUARTERS = 4 if LANES < 96 else 1  # array cycles per lane row
ACC_W = 40 if BUILD_R else 32
FRAC_W = 9 if BUILD_R else 0  # build R sums carry residual fractions


def ceil_div(a, b):
    return -(-a // b)


# Inputs change at a random time in each cycle, high phase or low, as the
# outputs of flops and of logic after them would. Every ready and valid the
# unit drives comes from flops, so it can be sampled anywhere in the cycle.
DRIVE_DELAYS_NS = (1, 2, 3, 4, 6, 7, 8, 9)
drive_rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "7")) + 101)


async def drive_point(dut):
    """The next time at which a driver may change inputs: after a rising edge, at a random delay."""
    await RisingEdge(dut.clk)
    await Timer(drive_rng.choice(DRIVE_DELAYS_NS), unit="ns")


async def wait_ready(dut, ready):
    """Hold valid until ready is seen, then move to the drive point after the transfer."""
    while True:
        await ReadOnly()
        if int(ready.value):
            break
        await drive_point(dut)
    await drive_point(dut)


class Job:
    """One job's shape, scales, sums and expected outputs."""

    def __init__(self, rng, slot, smode, batch, n, k, y_addr, y_stride, absmax=None):
        self.slot, self.smode, self.batch, self.n, self.k = slot, smode, batch, n, k
        self.y_addr, self.y_stride = y_addr, y_stride
        self.absmax = absmax or [random_bf16(rng, -20, 20, positive=True) for _ in range(batch)]
        self.tiles = []
        slices = ceil_div(k, 384)
        blocks = ceil_div(n, 256)
        for rb in range(blocks):
            rows = min(256, n - 256 * rb)
            for s in range(slices):
                kw = min(384, k - 384 * s)
                groups = ceil_div(kw, 4)
                self.tiles.append(dict(rb=rb, rows=rows, slice=s, k0=384 * s, kw=kw,
                                       groups=groups, packed=groups <= 32,
                                       c=ceil_div(kw, 128), rb_first=s == 0,
                                       rb_last=s == slices - 1,
                                       job_first=rb == 0 and s == 0,
                                       job_last=rb == blocks - 1 and s == slices - 1))
        self.scales = {}
        self.sums = {}

    def tile_command(self, tile):
        t = tile
        if self.smode == TENSOR:
            entries = 1 if t["job_first"] else 0
        elif self.smode == ROW:
            entries = t["rows"] if t["rb_last"] else 0
        else:
            entries = t["rows"] * t["c"]
        fields = {"SLOT": self.slot, "RB": t["rb"], "ROWS": t["rows"], "SLICE": t["slice"],
                  "K0": t["k0"], "KW": t["kw"], "GROUPS": t["groups"],
                  "PACKED": int(t["packed"]),
                  "LROWS": ceil_div(t["rows"], 3) if t["packed"] else t["rows"],
                  "PACK": 0, "SMODE": self.smode, "BATCH": self.batch,
                  "RB_FIRST": int(t["rb_first"]), "RB_LAST": int(t["rb_last"]),
                  "JOB_FIRST": int(t["job_first"]), "JOB_LAST": int(t["job_last"]),
                  "MS_BEATS": ceil_div(entries, 32), "MO_BEATS": 0, "MR_BEATS": 0,
                  "WT_BEATS": 1}
        word = 0
        for name, value in fields.items():
            word |= value << TC[name]
        return word, entries

    def job_info(self):
        fields = {"BATCH": self.batch, "N": self.n, "K": self.k, "SMODE": self.smode,
                  "Y_ADDR": self.y_addr, "Y_STRIDE": self.y_stride}
        word = 0
        for name, value in fields.items():
            word |= value << JI[name]
        return word


def random_bf16(rng, lo, hi, positive=False):
    sign = 0 if positive or rng.random() < 0.5 else 1
    return (sign << 15) | ((rng.randint(lo, hi) + 127) << 7) | rng.getrandbits(7)


def span_value(rng):
    """A span value anywhere in the accumulator range, with a random number of significant bits."""
    pick = rng.random()
    if pick < 0.05:
        return rng.choice([-(1 << (ACC_W - 1)), (1 << (ACC_W - 1)) - 1, 0, 1, -1])
    if pick < 0.35:
        return rng.randint(-(1 << (ACC_W - 1)), (1 << (ACC_W - 1)) - 1)
    bits = rng.randint(1, ACC_W - 1)
    value = rng.getrandbits(bits) | (1 << (bits - 1))
    return -value if rng.random() < 0.5 else value


def fill_random(job, rng, sum_range=None, scale_exp=(-20, 20), full_range=False):
    """Random scales and span sums; expected outputs follow from the model."""
    group_sum = (sum_range or 128 * 127) << FRAC_W
    row_sum = (sum_range or (1 << 21)) << FRAC_W
    ws_tensor = random_bf16(rng, *scale_exp)
    for t in job.tiles:
        scale_list = []
        if job.smode == TENSOR and t["job_first"]:
            scale_list = [ws_tensor]
        elif job.smode == ROW and t["rb_last"]:
            scale_list = [random_bf16(rng, *scale_exp) for _ in range(t["rows"])]
        elif job.smode == GROUP:
            scale_list = [random_bf16(rng, *scale_exp) for _ in range(t["rows"] * t["c"])]
        t["scales"] = scale_list
    job.ws_tensor = ws_tensor
    for t in job.tiles:
        t["sums"] = {}
        for tok in range(job.batch):
            for r in range(t["rows"]):
                if job.smode == GROUP:
                    t["sums"][(tok, r)] = [span_value(rng) if full_range else
                                           rng.randint(-group_sum, group_sum)
                                           for _ in range(t["c"])]
                elif t["rb_last"]:
                    t["sums"][(tok, r)] = [span_value(rng) if full_range else
                                           rng.randint(-row_sum, row_sum)]


def expected_outputs(job):
    """(token, n) -> BF16 bits from the exact model."""
    out = {}
    by_block = {}
    for t in job.tiles:
        by_block.setdefault(t["rb"], []).append(t)
    for rb, tiles in by_block.items():
        last = tiles[-1]
        for tok in range(job.batch):
            for r in range(last["rows"]):
                n = 256 * rb + r
                if job.smode == GROUP:
                    partials, scales = [], []
                    for t in tiles:
                        for c, p in enumerate(t["sums"][(tok, r)]):
                            partials.append(p)
                            scales.append(t["scales"][r * t["c"] + c])
                    partials = [Fraction(p, 1 << FRAC_W) for p in partials]
                    out[(tok, n)] = model.y_group(partials, scales, job.absmax[tok],
                                                  build_r=bool(BUILD_R))
                else:
                    ws = job.ws_tensor if job.smode == TENSOR else last["scales"][r]
                    total = Fraction(last["sums"][(tok, r)][0], 1 << FRAC_W)
                    out[(tok, n)] = model.y_row(total, ws, job.absmax[tok])
    return out


def bundles_of_tile(job, t, rng=None):
    """Span bundles of one tile in array order, one pass per token.

    Positions outside the mask carry random values, because nothing defines them.
    """
    def filler():
        return span_value(rng) if rng else 0

    result = []
    for tok in range(job.batch):
        pass_bundles = []
        closes = job.smode == GROUP or t["rb_last"]
        if closes:
            if t["packed"]:
                for m in range(ceil_div(t["rows"], 3)):
                    mask, values = 0, [filler(), filler(), filler()]
                    for j in range(3):
                        r = 3 * m + j
                        if r < t["rows"]:
                            mask |= 1 << j
                            values[j] = t["sums"][(tok, r)][0]
                    pass_bundles.append([mask, values, (t["rb"] << 8) | (3 * m), tok, 0])
            else:
                for r in range(t["rows"]):
                    sums = t["sums"][(tok, r)]
                    values = (sums + [filler(), filler(), filler()])[:3]
                    mask = (1 << len(sums)) - 1
                    pass_bundles.append([mask, values, (t["rb"] << 8) | r, tok, 0])
        if not pass_bundles:
            pass_bundles.append([0, [filler(), filler(), filler()], rng.getrandbits(24) if rng else 0,
                                 tok, 0])
        pass_bundles[-1][4] = 1
        result.extend(pass_bundles)
    return result


class Bench:
    def __init__(self, dut, rng, aw_ready_p=0.7, w_ready_p=0.7, gap_p=0.3, commit_delay=(0, 20)):
        self.dut, self.rng = dut, rng
        self.aw_ready_p, self.w_ready_p, self.gap_p = aw_ready_p, w_ready_p, gap_p
        self.commit_delay = commit_delay
        self.memory = {}
        self.bursts = []
        self.status = []
        self.errors = []
        self.credits = CREDITS
        self.blocks_ready = 0
        self.commits_sent = 0
        self.absmax = [[0] * 8 for _ in range(2)]
        self.job_words = [0, 0]
        self.tasks = []
        self.error_bursts = set()
        self.array_timing = False
        self.credit_waits = 0

    async def reset(self, first=True):
        dut = self.dut
        if first:
            start_clock_in_reset(dut, 10, "ns")
        dut.rst_n.value = 0
        for name in ["prs_seq_tc_dq_valid", "prs_dec_sc_valid", "prs_lut_sp_valid",
                     "prs_seq_commit", "prs_seq_dq_aw_ready", "prs_seq_dq_w_ready",
                     "prs_seq_dq_b_valid", "prs_seq_flush_req", "prs_seq_flush"]:
            getattr(dut, name).value = 0
        dut.prs_seq_job_info.value = 0
        dut.prs_act_absmax.value = 0
        dut.prs_seq_tc_dq.value = 0
        dut.prs_dec_sc_data.value = 0
        dut.prs_lut_sp_mask.value = 0
        dut.prs_lut_sp_value.value = 0
        dut.prs_lut_sp_row.value = 0
        dut.prs_lut_sp_token.value = 0
        dut.prs_lut_sp_end.value = 0
        dut.prs_seq_dq_b_resp.value = 0
        await ClockCycles(dut.clk, 3)
        await ReadOnly()
        for name in ["prs_dq_tc_ready", "prs_dq_sc_ready", "prs_dq_aw_valid", "prs_dq_w_valid"]:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # The AXI peer shares the reset, so its bursts in flight are gone too.
        self.pending_aw, self.pending_b, self.current = [], [], None
        if first:
            cocotb.start_soon(self.credit_monitor())
            cocotb.start_soon(self.aw_w_responder())
            cocotb.start_soon(self.status_monitor())

    def set_job(self, job):
        self.job_words[job.slot] = job.job_info()
        self.dut.prs_seq_job_info.value = self.job_words[0] | (self.job_words[1] << JI_W)
        for tok in range(8):
            self.absmax[job.slot][tok] = job.absmax[tok] if tok < job.batch else 0
        word = 0
        for s in range(2):
            for tok in range(8):
                word |= self.absmax[s][tok] << ((s * 8 + tok) * 16)
        self.dut.prs_act_absmax.value = word

    async def credit_monitor(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.prs_dq_credit.value):
                self.credits += 1
                assert self.credits <= CREDITS, "more credits returned than spent"

    async def send_tile_commands(self, jobs):
        dut = self.dut
        for job in jobs:
            for t in job.tiles:
                word, _ = job.tile_command(t)
                await drive_point(dut)
                dut.prs_seq_tc_dq_valid.value = 1
                dut.prs_seq_tc_dq.value = word
                await wait_ready(dut, dut.prs_dq_tc_ready)
                dut.prs_seq_tc_dq_valid.value = 0

    async def send_scales(self, jobs):
        dut = self.dut
        for job in jobs:
            for t in job.tiles:
                entries = t["scales"]
                for b in range(ceil_div(len(entries), 32)):
                    data = 0
                    for j in range(32):
                        i = 32 * b + j
                        value = entries[i] if i < len(entries) else self.rng.getrandbits(16)
                        data |= value << (16 * j)
                    await drive_point(dut)
                    while self.rng.random() < self.gap_p:
                        await drive_point(dut)
                    dut.prs_dec_sc_valid.value = 1
                    dut.prs_dec_sc_data.value = data
                    await wait_ready(dut, dut.prs_dq_sc_ready)
                    dut.prs_dec_sc_valid.value = 0

    async def send_bundles(self, jobs):
        """Bundles in array order. With array_timing a pass takes QUARTERS cycles per lane row and
        sends its bundles in the last quarter, as the array does, and cycles lost to credits are counted."""
        dut = self.dut
        for job in jobs:
            for t in job.tiles:
                lane_rows = ceil_div(t["rows"], 3) if t["packed"] else t["rows"]
                pass_start = True
                for mask, values, row, tok, end in bundles_of_tile(job, t, self.rng):
                    await drive_point(dut)
                    if self.array_timing and pass_start:
                        dut.prs_lut_sp_valid.value = 0
                        for _ in range((QUARTERS - 1) * lane_rows):
                            await drive_point(dut)
                    pass_start = bool(end)
                    while self.credits == 0 or self.rng.random() < self.gap_p:
                        dut.prs_lut_sp_valid.value = 0
                        if self.credits == 0:
                            self.credit_waits += 1
                        await drive_point(dut)
                    self.credits -= 1
                    dut.prs_lut_sp_valid.value = 1
                    dut.prs_lut_sp_mask.value = mask
                    packed = 0
                    for j, v in enumerate(values):
                        packed |= (v & ((1 << ACC_W) - 1)) << (j * ACC_W)
                    dut.prs_lut_sp_value.value = packed
                    dut.prs_lut_sp_row.value = row
                    dut.prs_lut_sp_token.value = tok
                    dut.prs_lut_sp_end.value = end
        await drive_point(dut)
        dut.prs_lut_sp_valid.value = 0

    async def send_commits(self, total_blocks):
        """Commit each row block after the previous one's status, as the sequencer does."""
        dut = self.dut
        for block in range(total_blocks):
            while len(self.status) < block:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, self.rng.randint(*self.commit_delay))
            await drive_point(dut)
            dut.prs_seq_commit.value = 1
            self.commits_sent += 1
            await drive_point(dut)
            dut.prs_seq_commit.value = 0

    async def aw_w_responder(self):
        dut = self.dut
        self.pending_aw = []
        self.pending_b = []
        self.current = None
        while True:
            pending_aw, pending_b = self.pending_aw, self.pending_b
            await drive_point(dut)
            dut.prs_seq_dq_aw_ready.value = int(self.rng.random() < self.aw_ready_p)
            dut.prs_seq_dq_w_ready.value = int(self.rng.random() < self.w_ready_p)
            if pending_b and self.rng.random() < 0.5:
                burst = pending_b.pop(0)
                dut.prs_seq_dq_b_valid.value = 1
                error = burst["index"] in self.error_bursts
                dut.prs_seq_dq_b_resp.value = 2 if error else 0
            else:
                dut.prs_seq_dq_b_valid.value = 0
                dut.prs_seq_dq_b_resp.value = 0
            await ReadOnly()
            if int(dut.prs_dq_aw_valid.value) and int(dut.prs_seq_dq_aw_ready.value):
                addr = int(dut.prs_dq_aw_addr.value)
                length = int(dut.prs_dq_aw_len.value) + 1
                assert self.commits_sent > len(self.status), "AW before the block's commit"
                assert 1 <= length <= 16, f"burst of {length} beats"
                assert addr % 64 == 0, f"unaligned burst {addr:#x}"
                assert addr // 4096 == (addr + 64 * length - 1) // 4096, \
                    f"burst {addr:#x} x{length} crosses 4 KiB"
                burst = {"addr": addr, "len": length, "beats": 0, "index": len(self.bursts)}
                self.bursts.append(burst)
                pending_aw.append(burst)
            current = self.current
            if int(dut.prs_dq_w_valid.value) and int(dut.prs_seq_dq_w_ready.value):
                if current is None:
                    assert pending_aw, "W beat before its AW"
                    current = pending_aw.pop(0)
                beat_addr = current["addr"] + 64 * current["beats"]
                data = int(dut.prs_dq_w_data.value)
                strb = int(dut.prs_dq_w_strb.value)
                for byte in range(64):
                    if (strb >> byte) & 1:
                        self.memory[beat_addr + byte] = (data >> (8 * byte)) & 0xFF
                current["beats"] += 1
                last = int(dut.prs_dq_w_last.value)
                assert last == (current["beats"] == current["len"]), \
                    f"WLAST wrong on beat {current['beats']} of {current['len']}"
                if last:
                    pending_b.append(current)
                    current = None
            self.current = current

    async def status_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.prs_dq_st_valid.value):
                self.status.append((int(dut.prs_dq_st_slot.value), int(dut.prs_dq_st_code.value),
                                    int(dut.prs_dq_st_loc.value)))

    def dump(self):
        dut = self.dut
        names = ["tc_wr_ptr", "tc_sc_ptr", "tc_pr_ptr", "bd_count", "commits", "issue_half",
                 "write_half", "claimed", "pass_count", "writer_active", "sc_beat"]
        state = {n: int(getattr(dut, n).value) for n in names}
        state["half_state"] = [int(dut.half_state[i].value) for i in range(2)]
        state["credits"] = self.credits
        for n in ["aw_busy", "aw_token", "rd_busy", "rd_token", "rd_beat", "rd_phase", "out_count",
                  "w_bursts", "beat_held", "aw_valid", "w_valid"]:
            state[n] = int(getattr(dut.u_write, n).value)
        state["bursts"] = len(self.bursts)
        dut._log.error("stuck: %s", state)

    def start_drivers(self, jobs, blocks):
        self.tasks = [cocotb.start_soon(self.send_tile_commands(jobs)),
                      cocotb.start_soon(self.send_scales(jobs)),
                      cocotb.start_soon(self.send_bundles(jobs)),
                      cocotb.start_soon(self.send_commits(blocks))]

    def stop_drivers(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        dut = self.dut
        for name in ["prs_seq_tc_dq_valid", "prs_dec_sc_valid", "prs_lut_sp_valid",
                     "prs_seq_commit"]:
            getattr(dut, name).value = 0

    async def run_jobs(self, jobs, timeout=200000):
        dut = self.dut
        blocks = sum(ceil_div(j.n, 256) for j in jobs)
        for job in jobs:
            self.set_job(job)
        self.start_drivers(jobs, blocks)
        for _ in range(timeout):
            await RisingEdge(dut.clk)
            if len(self.status) == blocks:
                break
        if len(self.status) != blocks:
            self.dump()
        assert len(self.status) == blocks, f"{len(self.status)} of {blocks} block statuses"
        await ClockCycles(dut.clk, 4)
        assert int(dut.prs_dq_idle.value) == 1, "unit not idle after the last status"
        assert self.credits == CREDITS, f"{self.credits} credits back of {CREDITS}"


def check_memory(bench, jobs):
    """Every output byte as the model predicts, and no other byte written."""
    expected_bytes = {}
    mismatches = []
    for job in jobs:
        for (tok, n), bits in expected_outputs(job).items():
            addr = job.y_addr + tok * job.y_stride + 2 * n
            expected_bytes[addr] = bits & 0xFF
            expected_bytes[addr + 1] = bits >> 8
    for addr, value in expected_bytes.items():
        got = bench.memory.get(addr)
        if got != value:
            mismatches.append((addr, got, value))
    stray = set(bench.memory) - set(expected_bytes)
    assert not stray, f"{len(stray)} bytes written outside the outputs, first {min(stray):#x}"
    assert not mismatches, f"{len(mismatches)} output bytes wrong, first {mismatches[:4]}"
    return len(expected_bytes) // 2


async def start(dut, seed_offset=0, **kwargs):
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "7")) + seed_offset)
    bench = Bench(dut, rng, **kwargs)
    await bench.reset()
    return bench, rng


def set_sums(job, fn):
    for t in job.tiles:
        for key in list(t["sums"]):
            t["sums"][key] = fn(t, key, t["sums"][key])


def is_subnormal(bits):
    return (bits & 0x7F80) == 0


def signed_zero(total, ws):
    """A subnormal scale counts as a zero of its own sign, and an integer zero sum as +0."""
    return 0x8000 if (total < 0) != bool(ws & 0x8000) else 0x0000


def check_subnormal_scale_rows(y, cases):
    """Outputs of rows with a subnormal scale, every token's activation scale positive."""
    for r in [r for r, (_, ws) in enumerate(cases) if is_subnormal(ws)]:
        total, ws = cases[r]
        want = signed_zero(total, ws)
        seen = {y[key] for key in y if key[1] == r}
        assert seen == {want}, f"row {r}: sum {total}, scale {ws:#06x} gives {sorted(map(hex, seen))}, " \
                               f"expected {want:#06x}"


@cocotb.test()
async def test_directed_row(dut):
    """Ties, tiny and huge scales, subnormal results, overflow and signed zeros, per row."""
    bench, rng = await start(dut, 1)
    job = Job(rng, 0, ROW, 2, 28, 384, 0x10000, 64 * 4, absmax=[0x42FE, 0x3F80])
    fill_random(job, rng)
    tile = job.tiles[-1]
    cases = [
        (0, 0x3F80), (5, 0x3F80), (-5, 0x3F80), (0, 0xBF80),          # zeros and signs
        (1, 0x0001), (7, 0x0040), (-3, 0x007F),                         # subnormal scale is zero
        (5, 0x8001), (-5, 0x807F), (0, 0x8001),                         # of its own sign
        (3, 0x0080), (1, 0x0080), (255, 0x0080), (-129, 0x0080),        # BF16 subnormal results
        ((1 << 21) - 1, 0x7F7F), (-(1 << 21), 0x7F7F), (1, 0x7F7F),     # overflow and huge
        (257, 0x3F80), (259, 0x3F80), (385, 0x3B80), (127, 0x3C01),     # ties in the rounding
        (1, 0x0100), (2, 0x0081), (0x3FFFFF // 3, 0x2000), (-1, 0x8080),
        (100, 0x1000), (-100, 0x0F00), (4095, 0xFF7F),
    ]
    for r, (total, ws) in enumerate(cases):
        tile["scales"][r] = ws
        for tok in range(2):
            tile["sums"][(tok, r)] = [total << FRAC_W]
    bench.set_job(job)
    await bench.run_jobs([job])
    count = check_memory(bench, [job])
    assert bench.status == [(0, 0, 0)]
    check_subnormal_scale_rows(expected_outputs(job), cases)
    dut._log.info("directed per-row outputs checked: %d", count)


@cocotb.test()
async def test_directed_group(dut):
    """Cancellation across groups, tiny scales and a zero activation scale, per group."""
    bench, rng = await start(dut, 2)
    job = Job(rng, 1, GROUP, 2, 5, 384 * 2 + 100, 0x20000, 64 * 2, absmax=[0x42FE, 0x0000])
    fill_random(job, rng)
    one = 0x3F80
    plan = {
        0: [127 << 19, 1, -(127 << 19), 0, 0, 0, 0],
        1: [1, 127 << 19, -(127 << 19), 3, -3, 0, 0],
        2: [16256, -16256, 0, 0, 0, 0, 0],
        3: [1, 1, 1, 1, 1, 1, 1],
        4: [-1, 0, 0, 0, 0, 0, 0],
    }
    scales = {0: one, 1: one, 2: one, 3: 0x0080, 4: 0x8080}
    for t in job.tiles:
        for r in range(t["rows"]):
            for c in range(t["c"]):
                g = 3 * t["slice"] + c
                t["scales"][r * t["c"] + c] = scales[r]
                for tok in range(2):
                    t["sums"][(tok, r)][c] = plan[r][g] << FRAC_W
    await bench.run_jobs([job])
    check_memory(bench, [job])
    y = expected_outputs(job)
    assert y[(0, 0)] == 0x3F80, f"cancellation case gives {y[(0, 0)]:#06x}"
    assert bench.status == [(1, 0, 0)]


SUBNORMAL_SCALES = (0x0001, 0x007F, 0x8001, 0x807F)


@cocotb.test()
async def test_directed_tensor_subnormal(dut):
    """Subnormal tensor scales of both signs: every output is a zero of the sign of A times the scale."""
    bench, rng = await start(dut, 17)
    totals = [5, -5, 0, 1, -1, (1 << 21) - 1, -(1 << 21)]
    jobs = []
    for i, ws in enumerate(SUBNORMAL_SCALES):
        job = Job(rng, i % 2, TENSOR, 2, 7, 500, 0x30000 + 0x1000 * i, 64, absmax=[0x42FE, 0x3F80])
        fill_random(job, rng)
        job.ws_tensor = ws
        job.tiles[0]["scales"] = [ws]
        for t in job.tiles:
            for tok, r in t["sums"]:
                t["sums"][(tok, r)] = [totals[r] << FRAC_W]
        jobs.append(job)
    for i in range(0, len(jobs), 2):
        pair = jobs[i:i + 2]
        bench.status = []
        bench.commits_sent = 0
        bench.memory = {}
        await bench.run_jobs(pair)
        check_memory(bench, pair)
        assert all(code == 0 for _, code, _ in bench.status), bench.status
        for job in pair:
            check_subnormal_scale_rows(expected_outputs(job), [(total, job.ws_tensor) for total in totals])


async def random_jobs(dut, seed_offset, modes, count, full_range=False, **kwargs):
    bench, rng = await start(dut, seed_offset, **kwargs)
    jobs = []
    for i in range(count):
        smode = modes[i % len(modes)]
        batch = rng.choice([1, 2, 3, 8])
        n = rng.choice([1, 2, 3, 17, 40, 256, 300])
        k = rng.choice([128, 129, 384, 500, 1000])
        stride = 64 * ceil_div(2 * n, 64) + 64 * rng.randint(0, 2)
        y_addr = 0x100000 * (i + 1) + 64 * rng.randint(0, 127)
        job = Job(rng, i % 2, smode, batch, n, k, y_addr, stride)
        fill_random(job, rng, full_range=full_range)
        jobs.append(job)
    # Both slots hold one job each at a time, so run jobs in pairs.
    total = 0
    for i in range(0, len(jobs), 2):
        pair = jobs[i:i + 2]
        bench.status = []
        bench.commits_sent = 0
        bench.memory = {}
        await bench.run_jobs(pair)
        total += check_memory(bench, pair)
        assert all(code == 0 for _, code, _ in bench.status), bench.status
    dut._log.info("random outputs checked: %d", total)


@cocotb.test()
async def test_random_row_tensor(dut):
    """Random per-tensor and per-row jobs."""
    await random_jobs(dut, 3, [TENSOR, ROW], 4)


@cocotb.test()
async def test_random_group(dut):
    """Random per-group jobs, including packed tails and one-row tiles."""
    await random_jobs(dut, 4, [GROUP], 4)


@cocotb.test()
async def test_random_mixed(dut):
    """Random jobs whose scale modes alternate, so row results follow group results."""
    await random_jobs(dut, 15, [GROUP, ROW, TENSOR, GROUP], 4)


@cocotb.test()
async def test_slverr(dut):
    """SLVERR on one burst gives code 0x30 with that burst's address, and later blocks still run."""
    bench, rng = await start(dut, 5)
    job = Job(rng, 0, ROW, 8, 600, 128, 0x7F000 + 64 * 40, 64 * 9)
    fill_random(job, rng)
    bench.error_bursts = {5}
    await bench.run_jobs([job])
    check_memory(bench, [job])
    failing = bench.bursts[5]
    first_block_bursts = [b for b in bench.bursts if b["index"] <= 5]
    assert bench.status[0] == (0, 0x30, failing["addr"]), (bench.status[0], failing["addr"])
    assert bench.status[1][1] == 0 and bench.status[2][1] == 0, bench.status
    assert first_block_bursts


@cocotb.test()
async def test_commit_gating(dut):
    """No write starts before its commit, and a full buffer holds the array back."""
    bench, rng = await start(dut, 6, commit_delay=(300, 400), gap_p=0.0)
    job = Job(rng, 1, TENSOR, 4, 256 * 5, 128, 0x300000, 512)
    fill_random(job, rng)
    await bench.run_jobs([job])
    check_memory(bench, [job])
    assert len(bench.status) == 5


@cocotb.test()
async def test_error_sign(dut):
    """Per group sums where a small term between a large one and its negation decides the result."""
    bench, rng = await start(dut, 7)
    job = Job(rng, 0, GROUP, 1, 8, 384 * 3, 0x40000, 64, absmax=[0x42FE])
    fill_random(job, rng)
    big = 127 << 19
    plan = {0: [big, 7, -big], 1: [big, 5, -big], 2: [big, 4, -big], 3: [big, 12, -big],
            4: [-big, -7, big], 5: [big, 1, -big], 6: [big, 3, 0, -big], 7: [7, big, -big]}
    for t in job.tiles:
        for r in range(t["rows"]):
            for c in range(t["c"]):
                g = 3 * t["slice"] + c
                t["scales"][r * t["c"] + c] = 0x3F80
                t["sums"][(0, r)][c] = (plan[r] + [0] * 9)[g] << FRAC_W
    await bench.run_jobs([job])
    check_memory(bench, [job])
    y = expected_outputs(job)
    assert y[(0, 0)] == 0x40E0 and y[(0, 4)] == 0xC0E0, (hex(y[(0, 0)]), hex(y[(0, 4)]))


@cocotb.test()
async def test_random_group_cancel(dut):
    """Random per-group rows whose large terms cancel, scales spread over 2^+-20."""
    bench, rng = await start(dut, 8)
    job = Job(rng, 1, GROUP, 3, 40, 384 * 4 + 50, 0x50000, 128)
    fill_random(job, rng)
    groups = sum(t["c"] for t in job.tiles if t["rb"] == 0)
    for r in range(job.n):
        ws = random_bf16(rng, -20, 20)
        big = rng.randint(1 << 13, 16256) * rng.choice([1, -1])
        for tok in range(job.batch):
            terms = [rng.randint(-40, 40) for _ in range(groups)]
            first, second = rng.sample(range(groups), 2)
            terms[first], terms[second] = big, -big
            i = 0
            for t in job.tiles:
                for c in range(t["c"]):
                    t["sums"][(tok, r)][c] = terms[i] << FRAC_W
                    t["scales"][r * t["c"] + c] = ws
                    i += 1
    await bench.run_jobs([job])
    count = check_memory(bench, [job])
    dut._log.info("cancellation outputs checked: %d", count)


@cocotb.test()
async def test_two_errors(dut):
    """Two SLVERR responses in one block report the first burst's address."""
    bench, rng = await start(dut, 9)
    job = Job(rng, 1, TENSOR, 4, 256, 128, 0x90000 + 64 * 60, 1024)
    fill_random(job, rng)
    bench.error_bursts = {1, 3}
    await bench.run_jobs([job])
    check_memory(bench, [job])
    assert len(bench.bursts) == 5, f"{len(bench.bursts)} bursts, the block has five"
    assert bench.status == [(1, 0x30, bench.bursts[1]["addr"])], bench.status


async def abort_job(bench, dut, job, hold_reset):
    """Start a job, then stop it in mid-write by flush or by reset."""
    blocks = ceil_div(job.n, 256)
    bench.set_job(job)
    bench.start_drivers([job], blocks)
    while len(bench.bursts) < 3:
        await RisingEdge(dut.clk)
    if hold_reset:
        bench.stop_drivers()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        for name in ["prs_dq_tc_ready", "prs_dq_sc_ready", "prs_dq_aw_valid",
                     "prs_dq_w_valid", "prs_dq_credit", "prs_dq_st_valid"]:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.clk)
        bench.memory.clear()
        await bench.reset(first=False)
        return
    await drive_point(dut)
    dut.prs_seq_flush_req.value = 1
    await ReadOnly()
    pending = int(dut.prs_dq_aw_valid.value)
    issued = len(bench.bursts)
    for _ in range(20000):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.prs_dq_idle.value) and not int(dut.prs_dq_aw_valid.value):
            break
    assert int(dut.prs_dq_idle.value), "no idle after flush request"
    assert len(bench.bursts) <= issued + pending, "a burst started after the flush request"
    await drive_point(dut)
    bench.stop_drivers()
    await drive_point(dut)
    dut.prs_seq_flush.value = 1
    await drive_point(dut)
    dut.prs_seq_flush.value = 0
    dut.prs_seq_flush_req.value = 0


async def run_after_abort(dut, seed_offset, hold_reset):
    bench, rng = await start(dut, seed_offset, aw_ready_p=0.3, w_ready_p=0.3)
    first = Job(rng, 0, ROW, 8, 700, 500, 0xA0000, 64 * 24)
    fill_random(first, rng)
    await abort_job(bench, dut, first, hold_reset)
    bench.credits = CREDITS
    bench.status = []
    bench.commits_sent = 0
    bench.memory = {}
    bench.bursts = []
    second = Job(rng, 1, GROUP, 2, 30, 700, 0xB0000, 128)
    fill_random(second, rng)
    await bench.run_jobs([second])
    check_memory(bench, [second])
    assert bench.status == [(1, 0, 0)], bench.status


@cocotb.test()
async def test_flush(dut):
    """Flush request stops new bursts and finishes started ones; flush frees everything."""
    await run_after_abort(dut, 10, hold_reset=False)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in mid-write keeps every ready and valid low, and the next job runs clean."""
    await run_after_abort(dut, 11, hold_reset=True)


async def measure_rate(dut, bench, jobs):
    """Bundles taken per cycle from the first bundle to the last."""
    pops = []

    async def count():
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.bd_pop.value):
                pops.append(cycle)

    task = cocotb.start_soon(count())
    await bench.run_jobs(jobs)
    task.cancel()
    return len(pops) / (pops[-1] - pops[0] + 1)


@cocotb.test()
async def test_throughput(dut):
    """With no stalls around it, the unit takes one span per cycle per lane of its datapath.

    Every bundle here carries three spans, so 96 lanes take a bundle per cycle and
    24 lanes a bundle every three cycles.
    """
    bench, rng = await start(dut, 12, gap_p=0.0, aw_ready_p=1.0, w_ready_p=1.0,
                             commit_delay=(0, 0))
    rates = {}
    for name, smode, k in [("per row, packed", ROW, 128), ("per group, unpacked", GROUP, 768)]:
        job = Job(rng, 0, smode, 4, 512, k, 0xC0000, 1024)
        fill_random(job, rng)
        bench.status = []
        bench.commits_sent = 0
        bench.memory = {}
        rates[name] = await measure_rate(dut, bench, [job])
        check_memory(bench, [job])
    dut._log.info("bundles per cycle: %s", rates)
    for name, rate in rates.items():
        assert rate >= 0.95 * SPANS / 3, f"{name}: {rate:.3f} bundles per cycle"


@cocotb.test()
async def test_array_pace(dut):
    """Bundles sent at the array's pace never wait for a credit, per group and per row.

    At 24 lanes a pass sends its bundles one per cycle in its last quarter,
    three spans each, against one span per cycle in the datapath, so the
    queue takes the backlog. At 96 lanes a packed per-group bundle holds
    three rows, which go through the chain side by side. The tiles of 128
    elements or fewer are packed.
    """
    bench, rng = await start(dut, 15, gap_p=0.0, aw_ready_p=1.0, w_ready_p=1.0,
                             commit_delay=(0, 0))
    bench.array_timing = True
    shapes = [(GROUP, 2, 256, 384 * 2 + 128), (ROW, 2, 300, 128), (TENSOR, 1, 256, 384),
              (GROUP, 2, 700, 100)]
    for smode, batch, n, k in shapes:
        job = Job(rng, 0, smode, batch, n, k, 0x200000, 64 * ceil_div(2 * n, 64))
        fill_random(job, rng)
        bench.status = []
        bench.commits_sent = 0
        bench.memory = {}
        bench.credit_waits = 0
        await bench.run_jobs([job])
        check_memory(bench, [job])
        dut._log.info("smode %d, batch %d, N %d, K %d: %d cycles waiting for a credit",
                      smode, batch, n, k, bench.credit_waits)
        assert bench.credit_waits == 0, f"the array waited {bench.credit_waits} cycles for credits"


@cocotb.test()
async def test_scale_reuse(dut):
    """Per row with two slices: every row block's scales land in the same store slot."""
    bench, rng = await start(dut, 13)
    job = Job(rng, 0, ROW, 2, 600, 700, 0xD0000, 64 * 20)
    fill_random(job, rng)
    await bench.run_jobs([job])
    check_memory(bench, [job])
    assert [code for _, code, _ in bench.status] == [0, 0, 0], bench.status


@cocotb.test()
async def test_scale_reuse_small(dut):
    """Two small per-row jobs whose scales take the same store words one after the other."""
    bench, rng = await start(dut, 14)
    first = Job(rng, 0, ROW, 1, 10, 700, 0xE0000, 64)
    second = Job(rng, 1, ROW, 2, 12, 700, 0xF0000, 64)
    fill_random(first, rng)
    fill_random(second, rng)
    await bench.run_jobs([first, second])
    check_memory(bench, [first, second])
    assert [code for _, code, _ in bench.status] == [0, 0], bench.status


# SPAN RETURNS
def span_returns(job):
    """Span returns at one span a cycle: every span of an unpacked per-group bundle after its first."""
    if job.smode != GROUP:
        return 0
    return sum(len(t["sums"][key]) - 1 for t in job.tiles if not t["packed"] for key in t["sums"])


async def watch_span_returns(dut, counts):
    issue = dut.u_fp.u_issue
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        held = int(issue.f0_valid.value)
        end = held and int(issue.f0_end.value)
        if int(issue.ret_due.value):
            counts["returns"] += 1
            if held and not end:
                counts["op_held"] += 1
        if end and int(issue.ret_busy.value):
            counts["end_held"] += 1


# With three spans a cycle a bundle goes through the chain whole and no span
# returns, so the test runs at 24 lanes only.
if SPANS == 1:
    @cocotb.test()
    async def test_span_return(dut):
        """Per-group rows of three and two groups a slice, each later span returning to the load."""
        bench, rng = await start(dut, 16, gap_p=0.0, aw_ready_p=1.0, w_ready_p=1.0,
                                 commit_delay=(0, 0))
        job = Job(rng, 0, GROUP, 2, 20, 384 + 200, 0x400000, 64)
        fill_random(job, rng)
        counts = {"returns": 0, "op_held": 0, "end_held": 0}
        task = cocotb.start_soon(watch_span_returns(dut, counts))
        await bench.run_jobs([job])
        task.cancel()
        dut._log.info("span returns %s", counts)
        assert counts["returns"] == span_returns(job), \
            f"{counts['returns']} span returns, expected {span_returns(job)}"
        assert counts["op_held"] > 0, "no op waited in the issue register behind a returning span"
        assert counts["end_held"] > 0, "no end op waited for the spans of its pass"
        count = check_memory(bench, [job])
        assert bench.status == [(0, 0, 0)], bench.status
        dut._log.info("outputs checked: %d", count)


# BUILD R: 40-BIT SPANS WITH 9 FRACTION BITS
def subnormal_count(outputs):
    return sum(1 for bits in outputs.values() if (bits & 0x7F80) == 0 and (bits & 0x7F))


if BUILD_R:
    @cocotb.test()
    async def test_r_random_full_range(dut):
        """Spans anywhere in the 40-bit range, per tensor, per row and per group."""
        await random_jobs(dut, 20, [TENSOR, ROW, GROUP], 6, full_range=True)

    @cocotb.test()
    async def test_r_directed_row(dut):
        """Sums of more than 24 bits, ties below the integer bit, range ends and tiny scales, per row."""
        bench, rng = await start(dut, 21)
        job = Job(rng, 1, ROW, 2, 28, 384, 0x60000, 64 * 4, absmax=[0x42FE, 0x3F80])
        fill_random(job, rng)
        tile = job.tiles[-1]
        top = 1 << 39
        # The first four are 24-bit ties that land on a BF16 tie, so the
        # direction of the first rounding shows in the output.
        cases = [
            ((1 << 33) + (1 << 25) + (1 << 9), 0x3F80), ((1 << 33) + (1 << 25) + (3 << 9), 0x3F80),
            ((1 << 24) + (1 << 16) + 1, 0x3F80), ((1 << 24) + (1 << 16) + 3, 0x3F80),
            (-(1 << 24) - 1, 0x3F80), ((1 << 25) + 2, 0xBF80),
            (top - 1, 0x3FFF), (-top, 0x3F80), (-top, 0xBFFF), (top - 1, 0x7F7F),
            (0, 0xBF80), (1, 0x3F80), (-1, 0x3F80), (1, 0x0080),               # zeros and 2^-9
            (1, 0x0001), ((1 << 33) + 1, 0x0040), (-(1 << 33) - 1, 0x007F),    # subnormal scale
            ((1 << 33) + 1, 0x8001), (-1, 0x807F), (0, 0x807F),                # of its own sign
            (77 << 9, 0x0080), (-(100 << 9) - 3, 0x0080), (255, 0x0080),       # BF16 subnormals
            (0x5A5A5A5A5A - top, 0x3F81), (0x123456789, 0x40FF), (-0x3FFFFFFFF, 0x3C01),
            ((1 << 34) - 1, 0x3FFF), (-(1 << 34), 0x3F80),
        ]
        for r, (total, ws) in enumerate(cases):
            tile["scales"][r] = ws
            for tok in range(2):
                tile["sums"][(tok, r)] = [total]
        bench.set_job(job)
        await bench.run_jobs([job])
        count = check_memory(bench, [job])
        assert bench.status == [(1, 0, 0)]
        y = expected_outputs(job)
        ties = [y[(0, r)] for r in range(4)]
        assert ties == [0x4B80, 0x4B81, 0x4700, 0x4701], [hex(v) for v in ties]
        assert y[(1, 10)] == 0x8000, hex(y[(1, 10)])
        assert subnormal_count(y) >= 4, "too few subnormal outputs"
        check_subnormal_scale_rows(y, cases)
        dut._log.info("directed build R per-row outputs checked: %d", count)

    @cocotb.test()
    async def test_r_directed_tensor(dut):
        """One tiny scale for the whole tensor, so most outputs are BF16 subnormals."""
        bench, rng = await start(dut, 22)
        job = Job(rng, 0, TENSOR, 3, 300, 500, 0x70000, 64 * 10,
                  absmax=[0x3F80, 0x3F00, 0x3E80])
        fill_random(job, rng)
        job.ws_tensor = 0x8080
        job.tiles[0]["scales"] = [0x8080]
        for t in job.tiles:
            for key in t["sums"]:
                t["sums"][key] = [rng.randint(-(127 << 9), 127 << 9)]
        await bench.run_jobs([job])
        count = check_memory(bench, [job])
        y = expected_outputs(job)
        assert subnormal_count(y) >= count // 2, "too few subnormal outputs"
        dut._log.info("per-tensor outputs checked: %d, subnormal %d", count, subnormal_count(y))

    @cocotb.test()
    async def test_r_directed_group(dut):
        """Cancellation where only the low part of a product survives, per group."""
        bench, rng = await start(dut, 23)
        job = Job(rng, 0, GROUP, 2, 8, 384 * 2 + 100, 0x80000, 64 * 2,
                  absmax=[0x42FE, 0x3F80])
        fill_random(job, rng)
        big = 127 << 28
        top = 1 << 39
        plan = {
            0: ([big, 1, -big, 0, 0, 0, 0], [0x3F80] * 7),
            1: ([big + 1, -big, 0, 0, 0, 0, 0], [0x3F80] * 7),
            2: ([top - 1, -(top - 1), 5, 0, 0, 0, 0], [0x3FFF] * 7),
            3: ([-top, 1 << 38, 1 << 38, 1, 0, 0, 0], [0x3F81] * 7),
            4: ([(37 << 9) + 5, -(3 << 9), 1, 0, 0, 1, 2], [0x0080] * 7),
            5: ([big + 12345, 3, -(big + 12345), 7, 0, 0, 0],
                [0x3F9B, 0x3F80, 0x3F9B, 0x3F80, 0x3F80, 0x3F80, 0x3F80]),
            6: ([0] * 7, [0xBF80] * 7),
            7: ([top - 1, -top, top - 1, -top, 1 << 35, -1, 3], [0x3FFF] * 7),
        }
        for t in job.tiles:
            for r in range(t["rows"]):
                terms, scales = plan[r]
                for c in range(t["c"]):
                    g = 3 * t["slice"] + c
                    t["scales"][r * t["c"] + c] = scales[g]
                    for tok in range(2):
                        t["sums"][(tok, r)][c] = terms[g]
        await bench.run_jobs([job])
        check_memory(bench, [job])
        assert bench.status == [(0, 0, 0)]
        y = expected_outputs(job)
        # With as = 1, the first two rows give exactly 2^-9.
        assert y[(0, 0)] == 0x3B00 and y[(0, 1)] == 0x3B00, (hex(y[(0, 0)]), hex(y[(0, 1)]))
        assert y[(0, 6)] == 0x0000, hex(y[(0, 6)])
        assert subnormal_count(y) >= 1, "no subnormal output"

    @cocotb.test()
    async def test_r_random_group_cancel(dut):
        """Random 40-bit terms whose high parts cancel, leaving low parts and small terms."""
        bench, rng = await start(dut, 24)
        job = Job(rng, 1, GROUP, 2, 40, 384 * 3 + 200, 0x90000, 128)
        fill_random(job, rng)
        groups = sum(t["c"] for t in job.tiles if t["rb"] == 0)
        for r in range(job.n):
            scales = [random_bf16(rng, -20, 20) for _ in range(groups)]
            small = 1 << rng.choice([4, 12, 20, 30])
            for tok in range(job.batch):
                terms = [rng.randint(-small, small) for _ in range(groups)]
                first, second = sorted(rng.sample(range(groups), 2))
                big = rng.randint(1 << 30, (1 << 38) - 1) * rng.choice([1, -1])
                terms[first], terms[second] = big + rng.randint(-(1 << 14), 1 << 14), -big
                scales[second] = scales[first]
                i = 0
                for t in job.tiles:
                    for c in range(t["c"]):
                        t["sums"][(tok, r)][c] = terms[i]
                        t["scales"][r * t["c"] + c] = scales[i]
                        i += 1
        await bench.run_jobs([job])
        count = check_memory(bench, [job])
        dut._log.info("build R cancellation outputs checked: %d", count)


# 61-BIT GROUP SUM
AS_ONE = 0x42FE  # absmax 127, whose activation scale is exactly 1
EDGE_ABSMAX = [AS_ONE, 0x3F80, 0x0080, 0x7F7F]
SPAN_LIMIT = 1 << (ACC_W - 1)
TOKEN_FACTORS = (1, -1, 2, -2, 4, -4, 8, -8)
ZERO_TERMS = ((0, 0x3F80), (0, 0xBF80), (0, 0x7F00), (0, 0xFF7F), (0, 0x0080), (0, 0x8001),
              (0, 0x8000), (5, 0x807F), (-3, 0x0001), (1, 0x8000))


def pow2(exponent, negative=False):
    """BF16 pattern of +-2^exponent."""
    assert -126 <= exponent <= 127, exponent
    return (0x8000 if negative else 0) | ((exponent + 127) << 7)


def bf16_exponent(bits):
    return ((bits >> 7) & 0xFF) - 127


def span_of(partial):
    fixed = Fraction(partial) * (1 << FRAC_W)
    assert fixed.denominator == 1, f"P_g {partial} is off the build's grid"
    assert -SPAN_LIMIT <= fixed < SPAN_LIMIT, f"P_g {partial} is outside the span range"
    return int(fixed)


def fits(terms):
    return all((Fraction(p) * (1 << FRAC_W)).denominator == 1 and
               abs(Fraction(p) * (1 << FRAC_W)) < SPAN_LIMIT // 8 for p, _ in terms)


def significant_bits(value):
    numerator = abs(value.numerator)
    return (numerator >> ((numerator & -numerator).bit_length() - 1)).bit_length() if numerator else 0


def round_half_even(value):
    whole = value.numerator // value.denominator
    rest = value - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    return whole


def as_fraction(terms):
    """The same products with nine bits moved from each scale into P_g, where the scale allows."""
    moved = []
    for partial, ws in terms:
        exponent = bf16_exponent(ws)
        if partial != 0 and -126 <= exponent <= 127 - FRAC_W:
            moved.append((Fraction(partial, 1 << FRAC_W), ws + (FRAC_W << 7)))
        else:
            moved.append((partial, ws))
    return moved


def group_slots(job, rb):
    """(tile, group of the tile) of one row block in ascending K."""
    return [(t, c) for t in job.tiles if t["rb"] == rb for c in range(t["c"])]


def place_group_rows(job, plan):
    """Every (token, n) of the plan gets its terms in ascending K, and rows shorter than
    the row's group count end in zero terms. The tokens of a row share its scales."""
    for (tok, n), terms in plan.items():
        scales = [ws for _, ws in plan[(0, n)]]
        assert [ws for _, ws in terms] == scales, f"row {n}: scales differ by token"
        slots = group_slots(job, n // 256)
        assert len(terms) <= len(slots), f"row {n} has {len(terms)} terms for {len(slots)} groups"
        padded = list(terms) + [ZERO_TERMS[(n + i) % len(ZERO_TERMS)]
                                for i in range(len(slots) - len(terms))]
        for (t, c), (partial, ws) in zip(slots, padded):
            t["sums"][(tok, n % 256)][c] = span_of(partial)
            t["scales"][(n % 256) * t["c"] + c] = ws


def read_output(bench, job, tok, n):
    addr = job.y_addr + tok * job.y_stride + 2 * n
    low, high = bench.memory.get(addr), bench.memory.get(addr + 1)
    assert low is not None and high is not None, f"output ({tok}, {n}) not written"
    return low | (high << 8)


def float64_scale(ws):
    value = float(np.array([ws], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)[0])
    return value if abs(value) >= 2.0 ** -126 else math.copysign(0.0, value)


def float64_sum(terms):
    """Ascending float64 sum from +0 and whether every product and partial sum was exact."""
    total, exact = 0.0, True
    for partial, ws in terms:
        scale = float64_scale(ws)
        term = float(partial) * scale
        exact &= Fraction(term) == Fraction(partial) * Fraction(scale)
        following = total + term
        exact &= Fraction(following) == Fraction(total) + Fraction(term)
        total = following
    return total, exact


def bf16_of_sum(total, negative, absmax):
    """y for an exact sum: BF16(RNE_24(RNE_24(acc) * as))."""
    scale = model.act_scale(absmax)
    value = model.rne(model.rne(Fraction(total)) * scale.value)
    return model.bf16_encode(model.Num(value, negative != scale.negative))


def check_exact_rows(bench, job, plan):
    """Outputs of rows whose float64 sum is exact, against that sum taken with Fraction."""
    checked = 0
    for (tok, n), terms in plan.items():
        total, exact = float64_sum(terms)
        if not exact:
            continue
        want = bf16_of_sum(Fraction(total), math.copysign(1.0, total) < 0, job.absmax[tok])
        seen = read_output(bench, job, tok, n)
        assert seen == want, f"row {n} token {tok}: {seen:#06x}, exact sum gives {want:#06x}"
        checked += 1
    return checked


def check_wanted_sums(bench, job, plan, wanted):
    """Rows with a sum worked out by hand: the model's acc and the outputs of every token."""
    for n, want in wanted.items():
        terms = plan[(0, n)]
        acc = model.group_sum([p for p, _ in terms], [ws for _, ws in terms])
        assert acc.value == want and (want != 0 or not acc.negative), \
            f"row {n}: model acc {acc}, by hand {want}"
        for tok in range(job.batch):
            seen = read_output(bench, job, tok, n)
            expect = bf16_of_sum(want, False, job.absmax[tok])
            assert seen == expect, f"row {n} token {tok}: {seen:#06x}, sum {want} gives {expect:#06x}"


async def run_group_plan(dut, seed_offset, rows, absmax, k, wanted=None, **kwargs):
    """One per-group job whose row n holds rows[n] for every token."""
    bench, rng = await start(dut, seed_offset, **kwargs)
    n = len(rows)
    job = Job(rng, seed_offset % 2, GROUP, len(absmax), n, k, 0x500000,
              64 * ceil_div(2 * n, 64), absmax=absmax)
    fill_random(job, rng)
    plan = {(tok, r): rows[r] for tok in range(job.batch) for r in range(n)}
    place_group_rows(job, plan)
    await bench.run_jobs([job])
    assert [code for _, code, _ in bench.status] == [0] * ceil_div(n, 256), bench.status
    if wanted:
        check_wanted_sums(bench, job, plan, wanted)
    exact = check_exact_rows(bench, job, plan)
    count = check_memory(bench, [job])
    dut._log.info("outputs checked: %d, against the exact sum: %d, against a sum by hand: %d",
                  count, exact, len(wanted or {}) * job.batch)
    return bench, job, exact


def spread_zeros(rng, terms, groups):
    """Zero terms of either sign at random places before, between and after the others."""
    terms = list(terms)
    while len(terms) < groups and rng.random() < 0.6:
        terms.insert(rng.randrange(len(terms) + 1), rng.choice(ZERO_TERMS))
    return terms


# (m, (numerator, exponent)) of tie_row
TIE_CASES = [
    (1, (1, -1)), (2, (1, -1)), (2, ((1 << 28) + 1, -29)), (1, ((1 << 28) - 1, -29)),
    (2, ((1 << 19) + 1, -20)), (1, ((1 << 19) - 1, -20)), (2, (3, -2)), (1, (1, -2)),
    (3, (1, -2)), (3, (3, -2)), (2, (-1, -1)), (1, (-1, -1)), (3, (-1, -1)), (4, (-1, -1)),
    (3, (-((1 << 28) + 1), -29)), (3, (-((1 << 28) - 1), -29)), (1, (-1, -2)), (2, (-3, -2)),
]
ALIGN_DISTANCES = (0, 1, 2, 3, 4, 60, 61, 62, 63, 64, 65, 66, 100, 150)
ALIGN_PATTERNS = ((1 << 61) - 1, (1 << 60) + 1, 1 << 60, 0x1A5A5A5A5A5A5A5B)
ALIGN_TERM = 0xB5A5B  # 20 bits, odd


def tie_row(m, numerator, exponent, shift, sign):
    """acc = 2^60 + m needs all 61 bits, r lands at the 61st and below, and then
    2^60 and m are taken off, leaving RNE_61(2^60 + m + r) - 2^60 - m."""
    terms = [(sign, pow2(60 + shift)), (sign * m, pow2(shift)),
             (sign * numerator, pow2(exponent + shift)),
             (-sign, pow2(60 + shift)), (-sign * m, pow2(shift))]
    rest = round_half_even(m + Fraction(numerator) * Fraction(2) ** exponent) - m
    return terms, sign * rest * Fraction(2) ** shift


def chunk_terms(value, shift, sign):
    """A value of up to 61 bits as three products of at most 21 significant bits."""
    return [(sign * (value >> 40), pow2(40 + shift)),
            (sign * ((value >> 20) & 0xFFFFF), pow2(20 + shift)),
            (sign * (value & 0xFFFFF), pow2(shift))]


def align_row(pattern, distance, shift, sign, term_sign):
    """A 61-bit acc, a 20-bit term whose top bit is `distance` places below the acc's,
    then the acc's own products and the term taken off, which leaves the rounding error."""
    lead = pattern.bit_length() - 1
    term = (term_sign * sign * ALIGN_TERM, pow2(lead - distance - 19 + shift))
    build = chunk_terms(pattern, shift, sign)
    terms = build + [term] + [(-p, ws) for p, ws in build] + [(-term[0], term[1])]
    want = None
    if distance >= 63:
        want = -term[0] * model.bf16_decode(term[1]).value
    return terms, want


def carry_rows(shift, sign):
    """61 ones plus a half unit carry into a new binade."""
    ones = (1 << 61) - 1
    build = chunk_terms(ones, shift, sign)
    take = [(-p, ws) for p, ws in build]
    unit = Fraction(2) ** shift
    rows = [
        (build + [(sign, pow2(shift - 1))] + take, sign * unit),
        (build + [(sign * ((1 << 28) - 1), pow2(shift - 29))] + take, Fraction(0)),
        (build + [(sign * ((1 << 28) + 1), pow2(shift - 29))] + take, sign * unit),
        (build + [(sign, pow2(shift - 1)), (sign, pow2(shift))] + take, sign * unit),
        (build + [(sign, pow2(shift - 1)), (sign * 3, pow2(shift))] + take, sign * 5 * unit),
        (build + [(-sign, pow2(shift - 1))] + take, -sign * unit),
    ]
    return rows


def tie_rows():
    rows, wanted = [], {}
    for shift in (0, 60, -90):
        for sign in (1, -1):
            for m, (numerator, exponent) in TIE_CASES:
                terms, want = tie_row(m, numerator, exponent, shift, sign)
                wanted[len(rows)] = want
                rows.append(terms)
    for shift in (0, -80, 60):
        for sign in (1, -1):
            for terms, want in carry_rows(shift, sign):
                wanted[len(rows)] = want
                rows.append(terms)
    return rows, wanted


def prepare_rows(rows, seed_offset, groups):
    """In build R every other row carries fraction bits in P_g, and every row gets zero terms."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "7")) + seed_offset)
    return [spread_zeros(rng, as_fraction(t) if BUILD_R and i % 2 else t, groups)
            for i, t in enumerate(rows)]


@cocotb.test()
async def test_group_sum_ties(dut):
    """Ties and near-ties at the 61st bit of the sum, both ways and both signs, and the
    carry of 61 ones plus a half unit into the next binade, at three exponents."""
    rows, wanted = tie_rows()
    assert sum(1 for w in wanted.values() if w != 0) >= len(wanted) // 2, "too few nonzero results"
    await run_group_plan(dut, 30, prepare_rows(rows, 30, 9), EDGE_ABSMAX, 384 * 3, wanted)


def alignment_rows():
    rows, wanted = [], {}
    for i, pattern in enumerate(ALIGN_PATTERNS):
        for distance in ALIGN_DISTANCES:
            for term_sign in (1, -1):
                sign = -1 if (i + distance) % 2 else 1
                terms, want = align_row(pattern, distance, 0, sign, term_sign)
                if want is not None:
                    wanted[len(rows)] = want
                rows.append(terms)
    for distance in (61, 64, 190):
        for term_sign in (1, -1):
            terms, want = align_row(ALIGN_PATTERNS[0], distance, 80, term_sign, 1)
            if want is not None:
                wanted[len(rows)] = want
            rows.append(terms)
    deep = [
        ([(1, pow2(90)), (1, pow2(30)), (-1, pow2(90))], Fraction(2) ** 30),
        ([(1, pow2(90)), (1, pow2(29)), (-1, pow2(90))], Fraction(0)),
        ([(0xFFFFF, pow2(60)), (0xABCDE, pow2(19)), (-0xFFFFF, pow2(60))], Fraction(0xABCDE << 19)),
        ([(0xFFFFF, pow2(60)), (0xABCDF, pow2(18)), (-0xFFFFF, pow2(60))], Fraction(0xABCE0 << 18)),
        ([(-0xFFFFF, pow2(60)), (-0xABCDF, pow2(18)), (0xFFFFF, pow2(60))], -Fraction(0xABCE0 << 18)),
        ([(0x80001, pow2(-20)), (-0x80000, pow2(-20))], Fraction(2) ** -20),
        ([(12345, pow2(50)), (-12345, pow2(50))], Fraction(0)),
        ([(12345, pow2(50)), (-12345, pow2(50)), (3, pow2(-60))], Fraction(3, 1 << 60)),
        ([(12345, pow2(50)), (-12345, pow2(50)), (3, pow2(-60)), (1, pow2(0)), (-1, pow2(0))],
         Fraction(3, 1 << 60)),
        ([(5, pow2(10)), (-5, pow2(10)), (0, pow2(127)), (1, pow2(-20)), (1, pow2(40)), (-1, pow2(40))],
         Fraction(1, 1 << 20)),
        ([(7, pow2(-30)), (-7, pow2(-30)), (1, pow2(60)), (1, pow2(-1)), (-1, pow2(60))], Fraction(0)),
        ([(7, pow2(-30)), (-7, pow2(-30)), (1, pow2(60)), (3, pow2(-1)), (-1, pow2(60))], Fraction(2)),
    ]
    for terms, want in deep:
        wanted[len(rows)] = want
        rows.append(terms)
    return rows, wanted


@cocotb.test()
async def test_group_sum_alignment(dut):
    """Alignment distances 0 to 4, 60 to 66 and far beyond, deep cancellation, and exact
    cancellation to +0 followed by more groups."""
    rows, wanted = alignment_rows()
    _, _, exact = await run_group_plan(dut, 31, prepare_rows(rows, 31, 9), EDGE_ABSMAX, 384 * 3, wanted)
    assert exact >= 4 * 13, f"only {exact} outputs had an exact float64 sum"


def zero_extreme_rows():
    ones = chunk_terms((1 << 61) - 1, 0, 1)
    take = [(-p, ws) for p, ws in ones]
    big = (1 << 28) - 1
    cases = [
        ([(1, pow2(40)), (1, pow2(15)), (1, pow2(-10)), (-1, pow2(40)), (-1, pow2(15))],
         Fraction(1, 1024)),
        ([(0, pow2(127)), (1, pow2(60)), (5, 0x8001), (1, pow2(0)), (0, pow2(-126, True)),
          (-1, pow2(60)), (3, 0x007F)], Fraction(1)),
        ([(0, 0xFF7F), (0, 0x8001), (-7, 0x0001), (0, 0x8000), (3, 0x807F)], Fraction(0)),
        ([(-3, 0x0001), (4, 0x8001), (1, pow2(0))], Fraction(1)),
        ([ones[0], (0, pow2(127)), ones[1], (0, pow2(127, True)), ones[2], (1, pow2(-1))] + take,
         Fraction(1)),
        ([(1, pow2(60)), (1, pow2(0)), (0, pow2(127)), (1, pow2(-1)), (7, 0x8040), (-1, pow2(60)),
          (-1, pow2(0))], Fraction(1)),
        ([(9, pow2(30)), (-9, pow2(30)), (0, 0xBF80)], Fraction(0)),
        ([(1, pow2(127)), (1, pow2(-126)), (-1, pow2(127)), (1, pow2(-126))], Fraction(2) ** -126),
        ([(3, pow2(-126)), (5, pow2(127)), (-5, pow2(127))], Fraction(0)),
        ([(1, 0x7F7F), (-1, 0x7F7F), (3, 0x00FF)], 3 * model.bf16_decode(0x00FF).value),
        ([(3, 0x00FF), (1, 0x7F7F), (-1, 0x7F7F)], Fraction(0)),
        ([(1, pow2(127)), (1, pow2(67)), (-1, pow2(127))], Fraction(2) ** 67),
        ([(1, pow2(127)), (1, pow2(66)), (-1, pow2(127))], Fraction(0)),
        ([(1, pow2(-66)), (1, pow2(-126)), (-1, pow2(-66))], Fraction(2) ** -126),
        ([(1, pow2(-65)), (1, pow2(-126)), (-1, pow2(-65))], Fraction(0)),
        ([(1, pow2(-65)), (3, pow2(-126)), (-1, pow2(-65))], Fraction(2) ** -124),
        ([(big, pow2(127)), (big, pow2(127)), (1 << 27, pow2(127))],
         Fraction(2 * big + (1 << 27)) * 2 ** 127),
        ([(-big, pow2(127)), (big, 0xFF00), (big, pow2(-126))], Fraction(-2 * big) * 2 ** 127),
        ([(big, pow2(-126)), (-big, pow2(-126, True)), (-1, pow2(-126))],
         Fraction(2 * big - 1) * Fraction(2) ** -126),
    ]
    rows, wanted = [], {}
    for terms, want in cases:
        for flip in (1, -1):
            wanted[len(rows)] = flip * want
            rows.append([(flip * p, ws) for p, ws in terms])
    if BUILD_R:
        tiny = Fraction(1, 1 << FRAC_W)
        for flip in (1, -1):
            wanted[len(rows)] = flip * tiny * Fraction(2) ** -125
            rows.append([(flip * tiny, pow2(-126)), (0, pow2(127)), (flip * tiny, pow2(-126))])
    return rows, wanted


@cocotb.test()
async def test_group_sum_zeros_extremes(dut):
    """Zero terms of either sign around nonzero ones, scales near 2^127 and 2^-126 in one
    row, and P = 1, 1, 1, -1, -1 with scales 2^40, 2^15, 2^-10, 2^40, 2^15 at as = 1."""
    rows, wanted = zero_extreme_rows()
    bench, job, exact = await run_group_plan(dut, 32, rows, EDGE_ABSMAX, 384 * 3, wanted)
    assert exact >= 4 * 14, f"only {exact} outputs had an exact float64 sum"
    seen = read_output(bench, job, 0, 0)
    assert seen == 0x3A80, f"the case of scales 2^40, 2^15, 2^-10, 2^40, 2^15 gives {seen:#06x}"


# RANDOM ROWS AT THE 61ST BIT
EDGE_DISTANCES = (0, 1, 2, 3, 4, 8, 20, 40, 52, 53, 54, 59, 60, 61, 62, 63, 64, 65, 66, 70, 100, 150)
TIE_KINDS = ("half", "half_up", "half_down", "quarter", "three_quarters", "one_and_half", "far")
P_BITS = 34 if BUILD_R else 28  # P_g's significant bits, its fraction bits included


def random_product(rng, lead, narrow):
    """P * ws with its top bit near 2^lead, a random mantissa and either sign on either factor."""
    bits = rng.randint(1, 10 if narrow else P_BITS)
    fixed = rng.getrandbits(bits) | (1 << (bits - 1))
    mantissa = rng.getrandbits(7) if rng.random() < 0.7 else 0
    exponent = min(127, max(-126, lead - (bits - 1) + FRAC_W))
    partial = Fraction(fixed if rng.random() < 0.5 else -fixed, 1 << FRAC_W)
    return partial, (0x8000 if rng.random() < 0.5 else 0) | ((exponent + 127) << 7) | mantissa


def tie_term(rng, acc):
    """A term at the 61st bit of acc: a half unit, just above or below it, a quarter,
    three quarters, one and a half, or far below, with either sign."""
    exponent = acc.numerator.bit_length() - acc.denominator.bit_length()
    if Fraction(2) ** exponent > abs(acc):
        exponent -= 1
    unit_exponent = exponent - 60
    kind = rng.choice(TIE_KINDS)
    k = rng.randint(3, 27)
    numerator, scale = {"half": (1, -1), "half_up": ((1 << k) + 1, -k - 1),
                        "half_down": ((1 << k) - 1, -k - 1), "quarter": (1, -2),
                        "three_quarters": (3, -2), "one_and_half": (3, -1),
                        "far": (rng.getrandbits(12) | 1, -rng.randint(4, 90))}[kind]
    numerator *= rng.choice((1, -1))
    exponent = unit_exponent + scale
    move = rng.randint(0, FRAC_W)
    if not -126 <= exponent + move <= 127:
        return None
    return Fraction(numerator, 1 << move), pow2(exponent + move)


def random_edge_row(rng, groups):
    """Products whose running sum fills the 61 bits, a term at its 61st bit, then the
    same products taken off again, so the rounding errors are what remains. A narrow
    row keeps every sum within float64 and takes off only some of its products."""
    most = max(1, min(3, (groups - 2) // 2))
    for _ in range(50):
        narrow = rng.random() < 0.25
        lead = rng.randint(-60, 60)
        built = [random_product(rng, lead, narrow)]
        for _ in range(rng.randint(1, most) - 1):
            distance = rng.choice((0, 1, 2, 3, 4, 8, 20, 30)) if narrow else rng.choice(EDGE_DISTANCES)
            built.append(random_product(rng, lead - distance, narrow))
        tie = []
        acc = model.group_sum([p for p, _ in built], [ws for _, ws in built]).value
        if not narrow and acc != 0:
            term = tie_term(rng, acc)
            if term is None:
                continue
            tie = [term]
        taken = [(-p, ws) for p, ws in built]
        if narrow:
            taken = rng.sample(taken, rng.randint(0, len(taken) - 1))
        elif rng.random() < 0.5:
            rng.shuffle(taken)
        terms = built + tie + taken
        if tie and rng.random() < 0.5:
            terms.append((-tie[0][0], tie[0][1]))
        if len(terms) > groups or not fits(terms):
            continue
        return spread_zeros(rng, terms, groups)
    raise AssertionError("no row drawn")


def token_terms(terms, tok):
    """Token tok's P_g are the row's times a signed power of two, so the sums differ by
    token and round the same way."""
    return [(p * TOKEN_FACTORS[tok], ws) for p, ws in terms]


async def run_edge_jobs(dut, bench, rng, shapes, modes):
    """Jobs of random edge rows, two at a time in the two slots, each pair under one
    of the driver modes (gap probability, array pace)."""
    exact = total = 0
    for i in range(0, len(shapes), 2):
        jobs, plans = [], []
        for j, (n, k, batch) in enumerate(shapes[i:i + 2]):
            absmax = [random_bf16(rng, -20, 20, positive=True) for _ in range(batch)]
            job = Job(rng, j, GROUP, batch, n, k, 0x600000 + 0x40000 * j,
                      64 * ceil_div(2 * n, 64) + 64 * rng.randint(0, 1), absmax=absmax)
            fill_random(job, rng)
            groups = len(group_slots(job, 0))
            plan = {}
            for r in range(n):
                terms = random_edge_row(rng, groups)
                for tok in range(batch):
                    plan[(tok, r)] = token_terms(terms, tok)
            place_group_rows(job, plan)
            jobs.append(job)
            plans.append(plan)
        bench.gap_p, bench.array_timing = modes[(i // 2) % len(modes)]
        bench.status = []
        bench.commits_sent = 0
        bench.memory = {}
        await bench.run_jobs(jobs)
        assert all(code == 0 for _, code, _ in bench.status), bench.status
        for job, plan in zip(jobs, plans):
            exact += check_exact_rows(bench, job, plan)
        total += check_memory(bench, jobs)
    dut._log.info("edge outputs checked: %d, against the exact sum: %d", total, exact)
    assert exact >= total // 10, f"only {exact} of {total} outputs had an exact float64 sum"


@cocotb.test()
async def test_group_sum_random_edges(dut):
    """Random rows at the 61st bit: ties, near-ties, far terms and zeros, with the
    products taken off again, over alignment distances 0 to 150."""
    bench, rng = await start(dut, 33)
    shapes = [(120, 384 * 3, 2), (90, 384 * 3 + 100, 2)]
    await run_edge_jobs(dut, bench, rng, shapes, [(0.3, False)])


@cocotb.test()
async def test_group_sum_revisit(dut):
    """One to five rows per tile, so a row's next groups arrive while its last sum may
    still be in the adder, with back-to-back bundles, random gaps and the array's pace."""
    bench, rng = await start(dut, 34, aw_ready_p=1.0, w_ready_p=1.0, commit_delay=(0, 0))
    shapes = [(1, 384 * 3 + 100, 1), (2, 384 * 3, 1), (1, 384 * 4, 2), (3, 384 * 2 + 300, 2),
              (5, 384 * 3 + 100, 1), (1, 384 + 128, 3)]
    await run_edge_jobs(dut, bench, rng, shapes * 2, [(0.0, False), (0.3, False), (0.0, True)])


# BUILD R: FRACTION BITS AND 42-BIT PRODUCTS
def wide_product_rows():
    """Two 42-bit products at distances 0 to 80, a carry from 61 ones built of P_g with
    fraction bits, and 34-bit P_g beside the largest and smallest scales."""
    wide = Fraction((1 << 34) - 1, 1 << FRAC_W)
    other = Fraction(0x2AAAAAAAB, 1 << FRAC_W)
    rows, wanted = [], {}
    for distance in (0, 5, 11, 18, 19, 20, 21, 22, 30, 40, 59, 60, 61, 62, 80):
        for sign in (1, -1):
            second = (sign * other, pow2(-distance) | 0x55)
            rows.append([(wide, 0x3FFF), second, (-wide, 0x3FFF), (-second[0], second[1])])
            rows.append([(-wide, 0x3FFF), second, (-second[0], second[1]), (wide, 0x3FFF)])
    low = Fraction((1 << 27) - 1, 1 << FRAC_W)
    for sign in (1, -1):
        build = [(sign * wide, pow2(36)), (sign * low, pow2(FRAC_W))]
        take = [(-p, ws) for p, ws in build]
        half = (sign * Fraction(1 << 8, 1 << FRAC_W), pow2(0))
        below = (sign * Fraction((1 << 8) - 1, 1 << FRAC_W), pow2(0))
        for middle, want in (([half], sign), ([below], 0), ([half, (sign, pow2(0))], sign)):
            wanted[len(rows)] = Fraction(want)
            rows.append(build + middle + take)
        wanted[len(rows)] = Fraction(0)
        rows.append([(sign * wide, 0x00FF), (sign * wide, 0x7F7F), (-sign * wide, 0x7F7F)])
        wanted[len(rows)] = sign * wide * model.bf16_decode(0x00FF).value
        rows.append([(sign * wide, 0x7F7F), (-sign * wide, 0x7F7F), (sign * wide, 0x00FF)])
    return rows, wanted


if BUILD_R:
    @cocotb.test()
    async def test_r_group_sum_wide_products(dut):
        """P_g of 34 significant bits with 9 fraction bits and exact products of up to 42 bits."""
        rows, wanted = wide_product_rows()
        widths = [significant_bits(p * model.bf16_decode(ws).value) for terms in rows for p, ws in terms]
        assert max(widths) == 42, f"the widest product has {max(widths)} significant bits"
        rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "7")) + 35)
        rows = [spread_zeros(rng, t, 7) for t in rows]
        _, _, exact = await run_group_plan(dut, 35, rows, EDGE_ABSMAX, 384 * 2 + 128, wanted)
        assert exact >= 4 * 6, f"only {exact} outputs had an exact float64 sum"
