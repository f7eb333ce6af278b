import collections
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotb.types import LogicArray
from cocotb.utils import get_sim_time

from env import RESET_QUIET, Testbench, now_cycle
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st
from wport import CLOCK_NS

LANES = 24
BUILD_R = 0
RING_BASE = 0x00_1000_0000
RING_SLOTS = 64

CONTROL_OUTPUTS = RESET_QUIET + ["irq"]
DATA_OUTPUTS = ["s_axil_bresp", "s_axil_rdata", "s_axil_rresp",
                "m_axi_w_arid", "m_axi_w_araddr", "m_axi_w_arlen", "m_axi_w_arsize", "m_axi_w_arburst",
                "m_axi_d_awid", "m_axi_d_awaddr", "m_axi_d_awlen", "m_axi_d_awsize", "m_axi_d_awburst",
                "m_axi_d_wdata", "m_axi_d_wstrb", "m_axi_d_wlast",
                "m_axi_d_arid", "m_axi_d_araddr", "m_axi_d_arlen", "m_axi_d_arsize", "m_axi_d_arburst"]
RESET_CYCLES = 8
WATCH_CYCLES = 400

# Address and control fields of each channel, by the valid that qualifies them.
# Their registers have no reset, so they are X until the first transfer.
CHANNEL_FIELDS = {
    "s_axil_bvalid": ["s_axil_bresp"],
    "s_axil_rvalid": ["s_axil_rresp"],
    "m_axi_w_arvalid": ["m_axi_w_arid", "m_axi_w_araddr", "m_axi_w_arlen", "m_axi_w_arsize", "m_axi_w_arburst"],
    "m_axi_d_awvalid": ["m_axi_d_awid", "m_axi_d_awaddr", "m_axi_d_awlen", "m_axi_d_awsize", "m_axi_d_awburst"],
    "m_axi_d_wvalid": ["m_axi_d_wstrb", "m_axi_d_wlast"],
    "m_axi_d_arvalid": ["m_axi_d_arid", "m_axi_d_araddr", "m_axi_d_arlen", "m_axi_d_arsize", "m_axi_d_arburst"],
}

# Inputs of the reset test. Valids from the peers stay low and readies high,
# and every data input is left undriven, so it reads Z.
IDLE_INPUTS = {
    "s_axil_awvalid": 0, "s_axil_wvalid": 0, "s_axil_bready": 1, "s_axil_arvalid": 0, "s_axil_rready": 1,
    "m_axi_w_arready": 1, "m_axi_w_rvalid": 0,
    "m_axi_d_awready": 1, "m_axi_d_wready": 1, "m_axi_d_bvalid": 0, "m_axi_d_arready": 1, "m_axi_d_rvalid": 0,
}


class Constant:
    def __init__(self, value):
        self.value = value


class SyncStandIn:
    """Takes the testbench's preset of the reset synchronizer, which the netlist has no register for."""

    class Flops:
        value = 0

        def __len__(self):
            return 2

    def __init__(self):
        self.sync = self.Flops()


class Netlist:
    """The netlist's top level as the RTL testbench expects to see it.

    Synthesis drops the parameters and renames the synchronizer's flops, so
    the parameters are given here and the synchronizer preset is dropped.
    Netlist flops start at X and see a falling reset when rst_n first falls.
    """

    def __init__(self, dut):
        self._dut = dut
        self.LANES = Constant(LANES)
        self.BUILD_R = Constant(BUILD_R)
        self.u_sync_rst = SyncStandIn()

    def __getattr__(self, name):
        return getattr(self._dut, name)

    def __dir__(self):
        # bus helpers find their signals by listing the handle
        return sorted(set(dir(self._dut)) | set(vars(self)))


def unknown(signal):
    return any(bit not in "01" for bit in str(signal.value))


class UnknownOutput(AssertionError):
    pass


class ControlWatch:
    """Fails the test at the first X or Z on a control output from the first fall of rst_n on.

    Every ready and valid output and irq are sampled a step after every clock
    edge. The address and control fields of a channel are sampled at the
    same points while its valid is high, and counted otherwise.
    """

    def __init__(self, dut):
        self.dut = dut
        self.controls = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
        self.channels = [(getattr(dut, valid), [(name, getattr(dut, name)) for name in fields])
                         for valid, fields in CHANNEL_FIELDS.items()]
        self.samples = {"reset": 0, "running": 0}
        self.fields_checked = 0
        self.idle_unknown = collections.Counter()  # field: samples with X or Z and its valid low
        self.task = cocotb.start_soon(self._run())

    def _sample(self):
        phase = "running" if str(self.dut.rst_n.value) == "1" else "reset"
        self.samples[phase] += 1
        problems = [f"{name} is {signal.value}" for name, signal in self.controls if unknown(signal)]
        for valid, fields in self.channels:
            high = str(valid.value) == "1"
            for name, signal in fields:
                if not unknown(signal):
                    self.fields_checked += high
                elif high:
                    problems.append(f"{name} is {signal.value} with its valid high")
                else:
                    self.idle_unknown[name] += 1
        if problems:
            raise UnknownOutput(f"{get_sim_time('ns')} ns, {phase} sample {self.samples[phase]}: "
                                + "; ".join(problems[:8]))

    async def _run(self):
        dut = self.dut
        while str(dut.rst_n.value) != "0":
            await dut.rst_n.value_change
        while True:
            # outputs settle within the step of the edge
            await Timer(1, unit="ps")
            self._sample()
            await dut.clk.value_change

    def check(self, log):
        log.info("control watch: %d samples in reset, %d after, %d field samples with their valid high; "
                 "fields with X or Z while their valid was low: %s", self.samples["reset"],
                 self.samples["running"], self.fields_checked,
                 ", ".join(f"{name} ({count})" for name, count in sorted(self.idle_unknown.items())) or "none")
        assert self.samples["reset"] > 0 and self.samples["running"] > 0, f"control watch samples {self.samples}"
        assert self.fields_checked > 0, "control watch saw no channel field with its valid high"


class WriteLanes:
    """Hands each W beat to the data-port RAM with its unwritten byte lanes set to 0.

    The netlist drives X in the lanes whose strobe is low in the last beat of
    a token whose outputs end inside a beat. AXI leaves those lanes open, but
    the RAM model turns the whole beat into an integer and would stop there.
    An X or Z in a written lane, in the strobes or in WLAST fails the test.
    """

    def __init__(self, tb):
        self.beats = 0
        self.cleared = 0  # beats with X or Z in unwritten lanes only
        channel = tb.ram.write_if.w_channel
        plain_recv = channel.recv

        async def recv():
            beat = await plain_recv()
            self.clean(beat)
            return beat

        channel.recv = recv

    def clean(self, beat):
        self.beats += 1
        data, strobes, last = str(beat.wdata), str(beat.wstrb), str(beat.wlast)
        where = f"W beat {self.beats}, taken at {get_sim_time('ns')} ns"
        if any(bit not in "01" for bit in strobes + last):
            raise UnknownOutput(f"{where}: WSTRB {strobes} WLAST {last}")
        width = len(data)
        lanes = [data[width - 8 * (lane + 1):width - 8 * lane] for lane in range(len(strobes))]
        unknown_lanes = [lane for lane, bits in enumerate(lanes) if any(bit not in "01" for bit in bits)]
        if not unknown_lanes:
            return
        written = [lane for lane in unknown_lanes if strobes[-1 - lane] == "1"]
        if written:
            raise UnknownOutput(f"{where}: X or Z in written byte lanes {written}, WSTRB {int(strobes, 2):#018x}")
        self.cleared += 1
        for lane in unknown_lanes:
            lanes[lane] = "0" * 8
        beat.wdata = LogicArray("".join(reversed(lanes)))


async def start(dut, seed):
    # Icarus applies a write at the end of the time step, so rst_n is driven
    # high a step before the testbench's monitors first read it
    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    watch = ControlWatch(dut)
    tb = Testbench(Netlist(dut), seed)
    tb.lanes = WriteLanes(tb)
    await tb.reset()
    await tb.setup_ring(RING_BASE, RING_SLOTS)
    return tb, watch


def expect_clean(tb, outcomes, count=1):
    codes = [outcome.code for outcome in outcomes]
    assert codes == [jb.ERR_NONE] * count, f"model outcomes {codes}, expected {count} job(s) without error"
    assert not tb.reset_watch.violations, "; ".join(tb.reset_watch.violations[:5])
    assert tb.reset_watch.low_samples > 0, "the reset watch never sampled rst_n low"
    tb.log.info("%d W beats, %d with X or Z in unwritten byte lanes only", tb.lanes.beats, tb.lanes.cleared)


# JOBS

async def run_one_job(dut, seed, *shape, **options):
    started = time.monotonic()
    tb, watch = await start(dut, seed)

    image = tb.factory.make(*shape, **options)
    outcomes = await tb.run_jobs([image])
    expect_clean(tb, outcomes)
    watch.check(tb.log)
    tb.log.info("job checked after %.0f s of wall time", time.monotonic() - started)


@cocotb.test()
async def test_gate_two_bit_job(dut):
    """Batch 1, K = 384, N = 32, two-bit packing, per-row scales, from the ring to BF16 outputs."""
    await run_one_job(dut, 31, 32, 384, pk.PACK_2BIT, st.SCALE_ROW)


@cocotb.test()
async def test_gate_three_of_four_group_batch(dut):
    """Batch 3, K = 450 (two slices), N = 37, three-of-four packing, per-group scales."""
    await run_one_job(dut, 32, 37, 450, pk.PACK_3OF4, st.SCALE_GROUP_MODE, batch=3)


# RESET IN A JOB

@cocotb.test()
async def test_gate_reset_mid_job(dut):
    """Reset with weight bursts outstanding and an activation read open, then a five-trit job of batch 2."""
    started = time.monotonic()
    tb, watch = await start(dut, 33)
    monitor = tb.monitor

    image = tb.factory.make(64, 1024, pk.PACK_5TRIT, st.SCALE_ROW, batch=4)
    tb.place(image)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([image]))

    def open_reads():
        return [b for b in monitor.read_bursts if b.epoch == monitor.epoch and b.rid == 1 and b.r_edge is None]

    for _ in range(4000):
        await RisingEdge(dut.clk)
        if tb.wport.outstanding() and open_reads():
            break
    bursts, reads = tb.wport.outstanding(), open_reads()
    assert bursts and reads, f"no cycle with both ports busy: {bursts} weight bursts, {len(reads)} activation reads"
    tb.log.info("reset at edge %d with %d weight bursts outstanding and activation read %#x len %d open",
                now_cycle(), bursts, reads[0].address, reads[0].length)

    in_reset, low = watch.samples["reset"], tb.reset_watch.low_samples
    await tb.reset()
    assert watch.samples["reset"] > in_reset and tb.reset_watch.low_samples > low, "rst_n was never sampled low"
    await tb.restart(RING_BASE, RING_SLOTS)

    outcomes = await tb.run_jobs([tb.factory.make(50, 200, pk.PACK_5TRIT, st.SCALE_TENSOR, batch=2)])
    expect_clean(tb, outcomes)
    watch.check(tb.log)
    tb.log.info("job after reset checked after %.0f s of wall time", time.monotonic() - started)


# RESET FROM X

@cocotb.test()
async def test_gate_reset_from_x(dut):
    """From X on every flop, the control outputs are low in reset and known for 400 cycles after it."""
    dut.rst_n.value = 0
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)
    signals = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
    problems = []
    samples = {"reset": 0, "released": 0}

    async def sample(phase):
        # outputs are sampled a step after each clock edge, once they have settled
        await Timer(1, unit="ps")
        samples[phase] += 1
        for name, signal in signals:
            if unknown(signal):
                problems.append(f"{name} is {signal.value} at {phase} sample {samples[phase]}")
            elif phase == "reset" and name in RESET_QUIET and str(signal.value) != "0":
                problems.append(f"{name} is {signal.value} with rst_n low")

    await sample("reset")
    for _ in range(2 * RESET_CYCLES):
        await dut.clk.value_change
        await sample("reset")

    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_n.value = 1
    for _ in range(2 * WATCH_CYCLES):
        await dut.clk.value_change
        await sample("released")

    data_unknown = [name for name in DATA_OUTPUTS if unknown(getattr(dut, name))]
    dut._log.info("%d samples in reset, %d after, data outputs with X or Z bits at the end: %s",
                  samples["reset"], samples["released"], ", ".join(data_unknown) or "none")
    assert samples["reset"] == 2 * RESET_CYCLES + 1 and samples["released"] == 2 * WATCH_CYCLES
    assert not problems, f"{len(problems)} control output samples: " + "; ".join(problems[:8])
