import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer

from env import RESET_QUIET, Testbench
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


# ONE JOB

@cocotb.test()
async def test_gate_two_bit_job(dut):
    """Batch 1, K = 384, N = 32, two-bit packing, per-row scales, from the ring to BF16 outputs."""
    started = time.monotonic()

    # Icarus applies a write at the end of the time step, so rst_n is driven
    # high a step before the testbench's monitors first read it
    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    tb = Testbench(Netlist(dut), 31)
    await tb.reset()
    await tb.setup_ring(RING_BASE, RING_SLOTS)

    image = tb.factory.make(32, 384, pk.PACK_2BIT, st.SCALE_ROW)
    outcomes = await tb.run_jobs([image])
    codes = [outcome.code for outcome in outcomes]
    assert codes == [0], f"model outcomes {codes}, expected one job without error"
    assert not tb.reset_watch.violations, "; ".join(tb.reset_watch.violations[:5])
    assert tb.reset_watch.low_samples > 0, "the reset watch never sampled rst_n low"
    tb.log.info("job checked after %.0f s of wall time", time.monotonic() - started)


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
