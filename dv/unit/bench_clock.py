import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate


def start_clock_in_reset(dut, period, unit):
    """Start the clock low with rst_n high, for the caller to drop rst_n in this time step.

    Both writes take effect before Verilator's first evaluation, because
    Verilator gives a top input and the module's copy of it separate random
    values and can otherwise see a rising clock at time 0. The caller's
    rst_n = 0 in the same time step is then a falling edge, which resets the
    flops whatever they started at. The first rising clock edge comes half a
    period later.
    """
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(1)
    return cocotb.start_soon(Clock(dut.clk, period, unit=unit).start(start_high=False))
