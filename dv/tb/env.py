import collections
import logging

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Edge, FallingEdge, First, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

from port_monitor import MonitorError, PortMonitor  # noqa: F401, MonitorError stays importable from env
from prs_model import build as bd
from prs_model import job as jb
from prs_model import reference as rf
from prs_model import stream as st
from wport import CLOCK_NS, RESP_DECERR, WeightPort, edge_number
REG_CYCLES = 2000  # watchdog on one register access, reset included
ADDR_W = 40
BEAT = 64
REGISTERS = [jb.REG_ID, jb.REG_VERSION, jb.REG_BUILD, jb.REG_CTRL, jb.REG_STATUS,
             jb.REG_RING_BASE_LO, jb.REG_RING_BASE_HI, jb.REG_RING_SIZE, jb.REG_RING_HEAD,
             jb.REG_RING_TAIL, jb.REG_RING_DONE, jb.REG_IRQ_STATUS, jb.REG_IRQ_ENABLE,
             jb.REG_ERR_CODE, jb.REG_ERR_LOC_LO, jb.REG_ERR_LOC_HI, jb.REG_ERR_JOB]


class FaultInjector:
    """Makes the data-port RAM answer SLVERR, or DECERR, on chosen beat addresses.

    A read or write of a beat in faults answers SLVERR, and DECERR when the
    beat is also in decerr. A write burst answers DECERR when any of its beats
    did.
    """

    def __init__(self, ram, faults):
        self.faults = faults
        self.decerr = set()
        self.hits = []
        read_if, write_if = ram.read_if, ram.write_if
        plain_read, plain_write = read_if._read, write_if._write
        plain_r_send, plain_b_send = read_if.r_channel.send, write_if.b_channel.send
        plain_aw_recv = write_if.aw_channel.recv
        self.read_decerr = False
        self.write_decerr = collections.deque()

        async def read(address, length):
            beat = address & ~(BEAT - 1)
            if beat in self.faults.d_read:
                self.hits.append(("read", address))
                self.read_decerr = beat in self.decerr
                raise OSError("injected read error")
            return await plain_read(address, length)

        async def write(address, data):
            beat = address & ~(BEAT - 1)
            if beat in self.faults.write:
                self.hits.append(("write", address))
                if beat in self.decerr and self.write_decerr:
                    self.write_decerr[-1] = True
                raise OSError("injected write error")
            return await plain_write(address, data)

        # The RAM answers SLVERR for a raised error, so the response is changed on its way out.
        async def r_send(response):
            if self.read_decerr:
                response.rresp = RESP_DECERR
                self.read_decerr = False
            await plain_r_send(response)

        async def aw_recv():
            request = await plain_aw_recv()
            self.write_decerr.append(False)
            return request

        async def b_send(response):
            if self.write_decerr and self.write_decerr.popleft():
                response.bresp = RESP_DECERR
            await plain_b_send(response)

        read_if._read = read
        write_if._write = write
        read_if.r_channel.send = r_send
        write_if.aw_channel.recv = aw_recv
        write_if.b_channel.send = b_send

    def reset(self):
        self.read_decerr = False
        self.write_decerr.clear()


def pause_generator(rng, fraction):
    while True:
        yield bool(rng.random() < fraction)


class WriteBurst:
    """One m_axi_d write burst: its AW, its W beats and its response, by edge number."""

    __slots__ = ("edge", "epoch", "rid", "address", "length", "w_edge", "strobes", "b_edge", "bresp")

    def __init__(self, edge, epoch, rid, address, length):
        self.edge = edge
        self.epoch = epoch
        self.rid = rid
        self.address = address
        self.length = length
        self.w_edge = None      # last W beat
        self.strobes = None     # W strobes, kept for record bursts only
        self.b_edge = None
        self.bresp = None


class ReadBurst:
    __slots__ = ("edge", "epoch", "rid", "address", "length", "r_edge")

    def __init__(self, edge, epoch, rid, address, length):
        self.edge = edge
        self.epoch = epoch
        self.rid = rid
        self.address = address
        self.length = length
        self.r_edge = None      # last R beat


RECORD_ID = 0
ALL_STROBES = (1 << BEAT) - 1
IRQ_ENABLE_OFFSET = 0x044
RING_DONE_OFFSET = 0x034
RING_SETUP_OFFSETS = (0x020, 0x024, 0x028)


class DataPortMonitor(PortMonitor):
    """Records m_axi_d bursts, their W beats and responses, irq and the register accesses the ordering checks need.

    Edges are counted from the start of the run. An epoch starts at every
    reset, and bursts still open at a reset are dropped. A broken port rule
    raises in this task, which fails the test at once.
    """

    label = "data port monitor"

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.writes = []
        self.reads = []
        self.events = []  # (edge, "AR" or "AW", id, address, len)
        self.error_responses = []  # (edge, "R" or "B", id, resp)
        self.write_bursts = []
        self.read_bursts = []
        self.irq_rises = []  # (edge, epoch)
        self.lite_writes = []  # (edge, epoch, offset) of AW handshakes on s_axil
        self.done_reads = []  # (edge, epoch, RING_DONE value)
        self.epoch = 0
        self.epoch_edges = [0]  # first edge of each epoch
        self.in_reset = False
        self._clear_open()
        self.task = cocotb.start_soon(self._run())

    def _clear_open(self):
        self.waiting_w = collections.deque()   # bursts whose AW came before their data
        self.early_w = collections.deque()     # W bursts that came before their AW
        self.beats = []
        self.waiting_b = {0: collections.deque(), 1: collections.deque()}
        self.waiting_r = {0: collections.deque(), 1: collections.deque()}
        self.lite_reads = collections.deque()
        self.irq_level = 0

    def _check(self, kind, rid, address, length, size, burst):
        last = address + BEAT * (length + 1) - 1
        if size != 6 or burst != 1:
            self._violate(f"{kind} {address:#x}: size {size} burst {burst}")
        if address % BEAT:
            self._violate(f"{kind} {address:#x}: not beat aligned")
        if address >> 12 != last >> 12:
            self._violate(f"{kind} {address:#x} len {length}: crosses a 4 KiB boundary")
        if kind == "AW" and rid == RECORD_ID and length:
            self._violate(f"record AW {address:#x} len {length}: a record is one beat")

    def _join(self, burst, beats):
        """Pair a burst with its W beats, which follow AW order."""
        edge = now_cycle()
        if len(beats) != burst.length + 1:
            self._violate(f"edge {edge}: AW {burst.address:#x} len {burst.length} has {len(beats)} W beats")
        burst.w_edge = beats[-1][0]
        if burst.rid == RECORD_ID:
            burst.strobes = [strobe for _, strobe in beats]
            partial = [i for i, strobe in enumerate(burst.strobes) if strobe != ALL_STROBES]
            if partial:
                strobe = burst.strobes[partial[0]]
                self._violate(f"record write {burst.address:#x} beat {partial[0]}: strobes {strobe:#018x}, "
                              "a record beat has every strobe set")

    async def _run(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        awvalid, arvalid, rvalid, bvalid = dut.m_axi_d_awvalid, dut.m_axi_d_arvalid, dut.m_axi_d_rvalid, dut.m_axi_d_bvalid
        wvalid, irq = dut.m_axi_d_wvalid, dut.irq
        lite_awvalid, lite_arvalid, lite_rvalid = dut.s_axil_awvalid, dut.s_axil_arvalid, dut.s_axil_rvalid
        while True:
            await clock_edge
            if not int(rst_n.value):
                if not self.in_reset:
                    self.in_reset = True
                    self.epoch += 1
                    self._clear_open()
                continue
            if self.in_reset:
                self.in_reset = False
                self.epoch_edges.append(now_cycle())
            edge = now_cycle()

            # DATA PORT
            if int(awvalid.value) and int(dut.m_axi_d_awready.value):
                entry = (int(dut.m_axi_d_awid.value), int(dut.m_axi_d_awaddr.value), int(dut.m_axi_d_awlen.value))
                self.writes.append(entry)
                self.events.append((edge, "AW") + entry)
                burst = WriteBurst(edge, self.epoch, *entry)
                self.write_bursts.append(burst)
                self.waiting_b[burst.rid].append(burst)
                self._check("AW", *entry, int(dut.m_axi_d_awsize.value), int(dut.m_axi_d_awburst.value))
                if self.early_w:
                    self._join(burst, self.early_w.popleft())
                else:
                    self.waiting_w.append(burst)
            if int(wvalid.value) and int(dut.m_axi_d_wready.value):
                self.beats.append((edge, int(dut.m_axi_d_wstrb.value)))
                if int(dut.m_axi_d_wlast.value):
                    beats, self.beats = self.beats, []
                    if self.waiting_w:
                        self._join(self.waiting_w.popleft(), beats)
                    else:
                        self.early_w.append(beats)
            if int(arvalid.value) and int(dut.m_axi_d_arready.value):
                entry = (int(dut.m_axi_d_arid.value), int(dut.m_axi_d_araddr.value), int(dut.m_axi_d_arlen.value))
                self.reads.append(entry)
                self.events.append((edge, "AR") + entry)
                burst = ReadBurst(edge, self.epoch, *entry)
                self.read_bursts.append(burst)
                self.waiting_r[burst.rid].append(burst)
                self._check("AR", *entry, int(dut.m_axi_d_arsize.value), int(dut.m_axi_d_arburst.value))
            if int(rvalid.value) and int(dut.m_axi_d_rready.value):
                rid = int(dut.m_axi_d_rid.value)
                resp = int(dut.m_axi_d_rresp.value)
                if resp:
                    self.error_responses.append((edge, "R", rid, resp))
                if int(dut.m_axi_d_rlast.value):
                    if not self.waiting_r[rid]:
                        self._violate(f"edge {edge}: RLAST on ID {rid} with no read outstanding")
                    self.waiting_r[rid].popleft().r_edge = edge
            if int(bvalid.value) and int(dut.m_axi_d_bready.value):
                rid = int(dut.m_axi_d_bid.value)
                resp = int(dut.m_axi_d_bresp.value)
                if resp:
                    self.error_responses.append((edge, "B", rid, resp))
                if not self.waiting_b[rid]:
                    self._violate(f"edge {edge}: write response on ID {rid} with no write outstanding")
                burst = self.waiting_b[rid].popleft()
                if burst.w_edge is None:
                    self._violate(f"edge {edge}: write response for AW {burst.address:#x} before its last W beat")
                burst.b_edge = edge
                burst.bresp = resp

            # INTERRUPT
            level = int(irq.value)
            if level and not self.irq_level:
                self.irq_rises.append((edge, self.epoch))
            self.irq_level = level

            # REGISTERS
            if int(lite_awvalid.value) and int(dut.s_axil_awready.value):
                self.lite_writes.append((edge, self.epoch, int(dut.s_axil_awaddr.value) & ~3))
            if int(lite_arvalid.value) and int(dut.s_axil_arready.value):
                self.lite_reads.append(int(dut.s_axil_araddr.value) & ~3)
            if int(lite_rvalid.value) and int(dut.s_axil_rready.value) and self.lite_reads:
                if self.lite_reads.popleft() == RING_DONE_OFFSET:
                    self.done_reads.append((edge, self.epoch, int(dut.s_axil_rdata.value) & 0xFFFF))


class ResponseDelay:
    """Holds each write response of an AxiRam for a fixed number of cycles, in order."""

    def __init__(self, dut, ram, latency):
        self.dut = dut
        self.latency = latency
        self.cycle = 0
        self.pending = collections.deque()
        self.channel = ram.write_if.b_channel
        self.plain_send = self.channel.send
        self.channel.send = self.send
        self.task = cocotb.start_soon(self._run())

    async def send(self, response):
        self.pending.append((self.cycle + self.latency, response))

    async def _run(self):
        clock_edge = RisingEdge(self.dut.clk)
        rst_n = self.dut.rst_n
        while True:
            await clock_edge
            self.cycle += 1
            if not int(rst_n.value):
                self.pending.clear()
                continue
            while self.pending and self.pending[0][0] <= self.cycle:
                _, response = self.pending.popleft()
                await self.plain_send(response)


RESET_QUIET = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
               "m_axi_w_arvalid", "m_axi_w_rready",
               "m_axi_d_awvalid", "m_axi_d_wvalid", "m_axi_d_bready", "m_axi_d_arvalid", "m_axi_d_rready"]


class ResetWatch:
    """Records any ready or valid output of the block that is high while rst_n is low."""

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.low_samples = 0
        self.signals = [(name, getattr(dut, name)) for name in RESET_QUIET]
        self.task = cocotb.start_soon(self._run())

    def _sample(self):
        self.low_samples += 1
        for name, signal in self.signals:
            if str(signal.value) != "0":
                self.violations.append(f"{name} is {signal.value} at {get_sim_time('ns')} ns with rst_n low")

    async def _run(self):
        dut = self.dut
        while True:
            if int(dut.rst_n.value):
                await FallingEdge(dut.rst_n)
            # asynchronous reset, so the outputs must already be low a step after the fall
            await Timer(1, unit="ps")
            while not int(dut.rst_n.value):
                self._sample()
                await First(Edge(dut.clk), RisingEdge(dut.rst_n))


class ArrayMonitor:
    """Records the edges at which a lane row enters the array.

    The valid is followed by its changes rather than sampled every cycle. One
    that rises at edge a and falls at edge b was high at edges a + 1 to b.
    """

    SIGNAL = "prs_lut_rd_valid_s1"

    def __init__(self, dut):
        self.dut = dut
        self.runs = []
        lut = getattr(dut, "u_lut", None)
        self.signal = getattr(lut, self.SIGNAL, None) if lut is not None else None
        if self.signal is not None:
            self.task = cocotb.start_soon(self._run())

    @property
    def present(self):
        return self.signal is not None

    @property
    def entries(self):
        return [edge for first, last in self.runs for edge in range(first + 1, last + 1)]

    async def _run(self):
        signal = self.signal
        while True:
            if str(signal.value) != "1":
                await RisingEdge(signal)
            start = now_cycle()
            await FallingEdge(signal)
            self.runs.append((start, now_cycle()))


class Testbench:
    def __init__(self, dut, seed, backpressure=0.0, w_latency=180, w_stall=0.1, w_spread=8, w_shuffle=True,
                 b_latency=0):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.config = jb.Config(build_r=int(dut.BUILD_R.value) if hasattr(dut, "BUILD_R") else 0,
                                lanes=int(dut.LANES.value) if hasattr(dut, "LANES") else 96,
                                addr_w=ADDR_W)
        self.log = logging.getLogger("cocotb.tb")
        self.model = jb.Engine(self.config)
        self.model_mem = jb.ModelMemory(ADDR_W)
        self.mem = SparseMemory(2 ** ADDR_W)
        self.faults = jb.Faults()
        self.factory = bd.JobFactory(self.rng, config=self.config)
        self.regions = {"w": [], "x": [], "y": [], "slot": []}
        self.measured = None
        self.order_state = {"epoch": None}
        self.order_matched = {}  # id of a checked outcome: (outcome, its record burst)

        # Reset falls after time 0 and before the first clock edge, and the
        # synchronizer output is set high first, so every asynchronous reset
        # sees a falling edge whatever the random initial state is. Silicon
        # needs no edge, because its resets act on the level.
        dut.rst_n.value = 1
        dut.u_sync_rst.sync.value = (1 << len(dut.u_sync_rst.sync)) - 1
        Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)

        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi_d"), dut.clk, dut.rst_n, reset_active_level=False, mem=self.mem)
        self.injector = FaultInjector(self.ram, self.faults)
        self.wport = WeightPort(dut, self.mem, self.rng, latency=w_latency, stall=w_stall,
                                spread=w_spread, shuffle=w_shuffle, ar_gap=backpressure)
        self.wport.faults = self.faults.w_read
        self.monitor = DataPortMonitor(dut)
        self.reset_watch = ResetWatch(dut)
        self.b_delay = ResponseDelay(dut, self.ram, b_latency) if b_latency else None
        for log in (self.axil.write_if.log, self.axil.read_if.log, self.ram.write_if.log, self.ram.read_if.log):
            log.setLevel(logging.WARNING)

        if backpressure:
            self.apply_backpressure(backpressure)

    def pause_channels(self):
        """Every channel of the data-port RAM and the AXI-Lite master that apply_backpressure pauses."""
        return (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
                self.ram.read_if.ar_channel, self.ram.read_if.r_channel,
                self.axil.write_if.aw_channel, self.axil.write_if.w_channel, self.axil.write_if.b_channel,
                self.axil.read_if.ar_channel, self.axil.read_if.r_channel)

    def apply_backpressure(self, fraction):
        """Pause every channel on a fraction of cycles, or on none for 0."""
        for channel in self.pause_channels():
            if fraction:
                channel.set_pause_generator(pause_generator(self.rng, fraction))
            else:
                # cocotbext-axi leaves a channel at the generator's last value when the generator is cleared
                channel.clear_pause_generator()
                channel.pause = False

    # RESET

    async def reset(self, cycles=8):
        await Timer(CLOCK_NS / 4, unit="ns")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.model.reset()
        self.wport.flush()
        self.injector.reset()
        await RisingEdge(self.dut.clk)

    async def restart(self, base, slots):
        """After a reset in mid-traffic: check that no port moved, take memory as it now is, set the ring up again."""
        assert not self.reset_watch.violations, "; ".join(self.reset_watch.violations[:5])
        for address, block in self.mem.segs.items():
            self.model_mem.write(address, block)
        self.clear_faults()
        self.wport.hold = None
        await self.check_registers()
        await self.setup_ring(base, slots)

    # MEMORY

    def poke(self, address, data):
        self.mem.write(address, bytes(data))
        self.model_mem.write(address, bytes(data))

    def place(self, image):
        """Place a job's inputs in both memories."""
        scratch = jb.ModelMemory(ADDR_W)
        self.factory.place(scratch, image)
        for base, block in scratch.blocks.items():
            self.poke(base, block)

    def add_fault(self, kind, address, decerr=False):
        """Make a beat answer an error: kind is d_read, w_read or write, as in the model's Faults."""
        getattr(self.faults, kind).add(address)
        if decerr:
            (self.wport.decerr if kind == "w_read" else self.injector.decerr).add(address)

    def clear_faults(self):
        for kind in (self.faults.d_read, self.faults.w_read, self.faults.write, self.wport.decerr,
                     self.injector.decerr):
            kind.clear()

    # REGISTERS

    async def write_reg(self, offset, value, strobe=0xF, expect=None):
        """Write a register on the block and in the model, and compare responses.

        A strobe that is not one run of byte lanes is driven on the ports
        directly, because the AXI-Lite master derives its strobes from the
        address and length.
        """
        data = value.to_bytes(4, "little")
        lanes = [i for i in range(4) if strobe >> i & 1]
        if lanes and lanes == list(range(lanes[0], lanes[-1] + 1)):
            start, stop = lanes[0], lanes[-1] + 1
            response = await with_timeout(self.axil.write(offset + start, data[start:stop]),
                                          REG_CYCLES * CLOCK_NS, "ns")
            resp = int(response.resp)
        else:
            lite = LiteDriver(self)
            await RisingEdge(self.dut.clk)
            lite.drive_write(offset, value, strobe)
            resp = (await lite.finish(write=True, limit=REG_CYCLES))["write"]
        want = self.model.write(offset, value, strobe)
        if expect is not None:
            assert want == expect, f"model answers {want} to write {offset:#x}"
        assert resp == want, f"write {offset:#x}={value:#x} strobe {strobe:#06b}: resp {resp}, model {want}"
        return want

    async def read_reg(self, offset):
        response = await with_timeout(self.axil.read(offset, 4), REG_CYCLES * CLOCK_NS, "ns")
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def check_registers(self, skip=()):
        for offset in REGISTERS:
            if offset in skip:
                continue
            value, resp = await self.read_reg(offset)
            want, want_resp = self.model.read(offset)
            assert (value, resp) == (want, want_resp), \
                f"register {offset:#05x}: read {value:#x} resp {resp}, model {want:#x} resp {want_resp}"
        assert int(self.dut.irq.value) == self.model.irq, "irq level differs from IRQ_STATUS & IRQ_ENABLE"

    # RING

    async def setup_ring(self, base, size, irq_enable=3):
        await self.write_reg(jb.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        await self.write_reg(jb.REG_RING_BASE_HI, base >> 32)
        await self.write_reg(jb.REG_RING_SIZE, size)
        await self.write_reg(jb.REG_IRQ_ENABLE, irq_enable)
        await self.write_reg(jb.REG_CTRL, 1)

    def write_descriptors(self, images, raw=None):
        """Write descriptors into the ring from RING_HEAD on."""
        index = self.model.head
        for i, image in enumerate(images):
            data = raw[i] if raw is not None else image.desc.pack()
            slot = self.model.slot_address(index)
            self.poke(slot, data)
            self.note_regions(image, slot)
            index = (index + 1) % self.model.slots
        return index

    def note_regions(self, image, slot):
        """Remember where a job may read and write, for the address checks."""
        d = image.desc
        self.regions["slot"].append((slot, slot + BEAT))
        self.regions["w"].append((d.w_addr, d.w_addr + d.w_len))
        for t in range(d.batch):
            x = d.x_addr + t * d.x_stride
            y = d.y_addr + t * d.y_stride
            self.regions["x"].append((x, x + jb.round_up(2 * d.k, BEAT)))
            self.regions["y"].append((y, y + jb.round_up(2 * d.n, BEAT)))

    def cycle_budget(self, images):
        total = 20000
        for image in images:
            d = image.desc
            beats = max(d.w_len, len(image.stream)) // BEAT
            act = 2 * d.batch * -(-2 * d.k // BEAT)
            total += 4 * (beats + act) + 4 * d.batch * d.n * -(-d.k // st.SLICE_K)
        return total

    async def wait_irq(self, budget):
        dut = self.dut
        if not int(dut.irq.value):
            timer = ClockCycles(dut.clk, budget)
            fired = await First(RisingEdge(dut.irq), timer)
            assert fired is not timer and int(dut.irq.value), f"watchdog: no interrupt within {budget} cycles"
        if self.wport.window is not None:
            self.measured = self.wport.close_window()
        await ClockCycles(dut.clk, 2)

    async def run_jobs(self, images, check=True, raw=None, budget=None):
        """Submit jobs, wait for the interrupt and check everything against the model."""
        for image in images:
            self.place(image)
        head = self.write_descriptors(images, raw)
        self.wport.open_window()
        await self.write_reg(jb.REG_RING_HEAD, head)
        outcomes = self.model.run(self.model_mem, self.faults)
        budget = budget or self.cycle_budget(images)
        await self.wait_irq(budget)
        await self.settle(budget)
        self.locate_write_errors(outcomes)
        if check:
            await self.check(outcomes, images)
        return outcomes

    def locate_write_errors(self, outcomes):
        """Take the burst address of an output write error from the port record.

        Burst lengths are free, so the model knows only the faulted beats. The
        expected location is the AWADDR of the first burst that covered a
        faulted beat of the failing row block, because write responses on one
        ID return in order.
        """
        for outcome in outcomes:
            if outcome.code != jb.ERR_Y_WRITE:
                continue
            beats = {address & ~(BEAT - 1) for address, _ in
                     jb.output_image(outcome.desc, self.config, outcome.failed_block)} & self.faults.write
            hits = [(rid, address, length) for rid, address, length in self.monitor.writes
                    if rid == 1 and any(address <= beat < address + BEAT * (length + 1) for beat in beats)]
            assert hits, "no output burst covered a faulted beat"
            if len(beats) == 1:
                assert len(hits) == 1, f"expected one output burst over the faulted beat, saw {len(hits)}"
            outcome.location = hits[0][1]
            if self.model.err_job == outcome.index:
                self.model.err_loc = outcome.location
            outcome.record = jb.record_bytes(outcome.code, outcome.desc.tag, outcome.location)
            self.model_mem.write(outcome.slot_addr, outcome.record)

    async def settle(self, budget):
        """Wait until RING_DONE reaches the model's value, then a little longer."""
        waited = 0
        while True:
            done, _ = await self.read_reg(jb.REG_RING_DONE)
            if done == self.model.done:
                break
            assert waited < budget, f"watchdog: RING_DONE is {done} after {budget} cycles, model {self.model.done}"
            await ClockCycles(self.dut.clk, 200)
            waited += 200
        await ClockCycles(self.dut.clk, 20)

    async def check(self, outcomes, images):
        self.check_protocol(outcomes)
        self.check_memory(outcomes)
        self.check_reference(outcomes, images)
        await self.check_registers()

    def check_protocol(self, outcomes=()):
        violations = self.wport.violations + self.monitor.violations
        for rid, address, length, _ in self.wport.bursts:
            if not self.inside("w", address, length):
                violations.append(f"weight AR {address:#x} len {length} outside every stream")
        for rid, address, length in self.monitor.reads:
            kind = "slot" if rid == 0 else "x"
            if not self.inside(kind, address, length):
                violations.append(f"data AR id {rid} {address:#x} len {length} outside its regions")
        for rid, address, length in self.monitor.writes:
            kind = "slot" if rid == 0 else "y"
            if not self.inside(kind, address, length):
                violations.append(f"data AW id {rid} {address:#x} len {length} outside its regions")
        violations += self.check_completion_order(outcomes)
        assert not violations, "protocol: " + "; ".join(violations[:5])

    # COMPLETION ORDER

    def check_completion_order(self, outcomes):
        """The ordering rules of the interface specification for output writes, records, RING_DONE and irq.

        Records are matched to the model's jobs in ring order, one each, from
        the last check on within the current reset epoch. A record counts as
        issued at the first of its AW and W handshakes. An output burst is
        placed in a job and row block by its addresses, and a burst that
        touches the outputs of more than one job of the check is left out.
        """
        monitor = self.monitor
        epoch = monitor.epoch
        if self.order_state["epoch"] != epoch:
            self.order_state = {"epoch": epoch, "cursor": 0, "mark": monitor.epoch_edges[-1], "quiet": set()}
        state = self.order_state
        violations = []
        records = [b for b in monitor.write_bursts if b.epoch == epoch and b.rid == RECORD_ID]
        fresh = [o for o in outcomes if id(o) not in self.order_matched]
        pending = records[state["cursor"]:]
        if len(pending) != len(fresh):
            violations.append(f"{len(pending)} record writes since the last check for {len(fresh)} jobs "
                              f"(slots {[hex(b.address) for b in pending[:6]]})")
        window = [b for b in monitor.write_bursts if b.epoch == epoch and b.edge > state["mark"]]
        outputs = [b for b in window if b.rid == 1]
        # an output burst issued before the last check can still be open at an error record
        epoch_outputs = [b for b in monitor.write_bursts if b.epoch == epoch and b.rid == 1]
        reads = [b for b in monitor.read_bursts if b.epoch == epoch]
        weights = [(number, edge) for number, edge in enumerate(self.wport.ar_edges)
                   if edge >= monitor.epoch_edges[-1]]
        placed = self.place_outputs(fresh, outputs)
        violations += self.check_block_order(fresh, placed)

        for position, (outcome, record) in enumerate(zip(fresh, pending)):
            self.order_matched[id(outcome)] = (outcome, record)
            if outcome.code == jb.ERR_NONE and not outcome.irq_done:
                state["quiet"].add(id(record))
            job = f"job {outcome.index}"
            if record.address != outcome.slot_addr:
                violations.append(f"record at {record.address:#x} where ring order puts {job} at "
                                  f"{outcome.slot_addr:#x}")
            if record.w_edge is None:
                violations.append(f"{job}: record AW at edge {record.edge} never sent its beat")
                continue
            issued = min(record.edge, record.w_edge)
            mine = [b for b, where in placed.items() if where[0] == position]
            late = [b for b in mine if b.b_edge is None or b.b_edge >= issued]
            if late:
                b = late[0]
                violations.append(f"{job}: record issued at edge {issued} before the response of output "
                                  f"AW {b.address:#x} (AW edge {b.edge}, B edge {b.b_edge})")
            answered = record.b_edge
            ahead = [b for b, where in placed.items() if where[0] == position + 1
                     and (answered is None or b.edge <= answered)]
            if ahead:
                b = ahead[0]
                violations.append(f"{job}: output AW {b.address:#x} of the next job at edge {b.edge} before the "
                                  f"record's response (B edge {answered})")
            if outcome.code not in (jb.ERR_NONE, jb.ERR_REC_WRITE):
                violations += self.check_drained(job, issued, epoch_outputs, reads, weights)
        state["cursor"] += len(fresh)

        violations += self.check_done_reads(state)
        violations += self.check_irq_causes(records, state)
        state["mark"] = now_cycle()
        return violations

    def place_outputs(self, outcomes, outputs):
        """Map each output burst that touches one job's outputs only to (job position, first and last row block)."""
        mask = self.config.addr_mask
        spans = []
        for position, outcome in enumerate(outcomes):
            d = outcome.desc
            if d is None:
                continue
            for t in range(d.batch):
                spans.append((position, (d.y_addr + t * d.y_stride) & mask, 2 * d.n))
        placed = {}
        for burst in outputs:
            end = burst.address + BEAT * (burst.length + 1)
            hits = [(position, max(burst.address, start) - start, min(end, start + size) - start - 1)
                    for position, start, size in spans if start < end and burst.address < start + size]
            if len({position for position, _, _ in hits}) != 1:
                continue
            first = min(low for _, low, _ in hits) // 2 // st.TILE_ROWS
            last = max(high for _, _, high in hits) // 2 // st.TILE_ROWS
            placed[burst] = (hits[0][0], first, last)
        return placed

    def check_block_order(self, outcomes, placed):
        """Output bursts of a row block follow every response of the blocks before it, in this job and earlier ones.

        A burst of a failing job past the blocks the model wrote or left open
        was written past the first error.
        """
        violations = []
        for burst, (position, first, last) in placed.items():
            outcome = outcomes[position]
            job = f"job {outcome.index}"
            if first != last:
                violations.append(f"{job}: output AW {burst.address:#x} len {burst.length} at edge {burst.edge} "
                                  f"spans row blocks {first} and {last}")
            if outcome.code != jb.ERR_NONE:
                allowed = {b.block for b in outcome.blocks}
                if outcome.failed_block is not None:
                    allowed.add(outcome.failed_block.block)
                if last not in allowed:
                    violations.append(f"{job}: output AW {burst.address:#x} at edge {burst.edge} writes row block "
                                      f"{last}, past the first error (code {outcome.code:#04x})")

        # latest response of every earlier row block, in job and block order
        groups = collections.defaultdict(list)
        for burst, (position, first, _) in placed.items():
            groups[(position, first)].append(burst)
        latest = None
        for key in sorted(groups):
            bursts = groups[key]
            if latest is not None:
                early = [b for b in bursts if latest[0] is None or latest[0] >= b.edge]
                if early:
                    b, (response, answered) = early[0], latest
                    position, first = key
                    violations.append(f"job {outcomes[position].index}: output AW {b.address:#x} of row block "
                                      f"{first} at edge {b.edge} before the response of AW {answered.address:#x} "
                                      f"of job {outcomes[placed[answered][0]].index} row block "
                                      f"{placed[answered][1]} (B edge {response})")
            for b in bursts:
                if latest is None or (latest[0] is not None and (b.b_edge is None or b.b_edge > latest[0])):
                    latest = (b.b_edge, b)
        return violations

    def check_drained(self, job, written, outputs, reads, weights):
        """An error record is issued only once every transaction the engine issued before it has finished."""
        violations = []
        open_writes = [b for b in outputs if b.edge < written and (b.b_edge is None or b.b_edge >= written)]
        open_reads = [b for b in reads if b.edge < written and (b.r_edge is None or b.r_edge >= written)]
        open_bursts = [number for number, edge in weights
                       if edge < written and self.wport.last_beat_edges.get(number, written) >= written]
        if open_writes:
            b = open_writes[0]
            violations.append(f"{job}: error record issued at edge {written} with output AW {b.address:#x} unanswered")
        if open_reads:
            b = open_reads[0]
            violations.append(f"{job}: error record issued at edge {written} with data AR id {b.rid} {b.address:#x} "
                              "not finished")
        if open_bursts:
            _, address, length, _ = self.wport.bursts[open_bursts[0]]
            violations.append(f"{job}: error record issued at edge {written} with {len(open_bursts)} weight bursts "
                              f"not finished, first {address:#x} len {length}")
        return violations

    def check_done_reads(self, state):
        """Each value RING_DONE reads past a slot needs that slot's record written first.

        The record must follow the slot's last descriptor read, so a record
        of an earlier pass round the ring does not count. After a write to
        the ring setup registers a read of 0 is no step.
        """
        monitor = self.monitor
        epoch = state["epoch"]
        violations = []
        setups = [edge for edge, e, offset in monitor.lite_writes if e == epoch and offset in RING_SETUP_OFFSETS]
        previous_edge, previous = monitor.epoch_edges[-1], 0
        for edge, e, value in monitor.done_reads:
            if e != epoch:
                continue
            # a setup write sets RING_DONE to 0, unless it answered SLVERR and changed nothing
            before = {previous}
            if any(previous_edge < setup < edge for setup in setups):
                before.add(0)
            previous_edge, previous = edge, value
            if edge <= state["mark"] or value in before:
                continue
            slot = self.model.slot_address((value - 1) % self.model.slots)
            fetched = [b.edge for b in monitor.read_bursts
                       if b.epoch == epoch and b.rid == 0 and b.address == slot and b.edge < edge]
            since = fetched[-1] if fetched else monitor.epoch_edges[-1]
            written = [b.w_edge for b in monitor.write_bursts
                       if b.epoch == epoch and b.rid == RECORD_ID and b.address == slot
                       and b.w_edge is not None and since < b.w_edge < edge]
            if not written:
                violations.append(f"RING_DONE read {value} at edge {edge} before the record of slot {slot:#x} "
                                  f"was written (descriptor read at edge {since})")
        return violations

    def check_irq_causes(self, records, state):
        """Every rise of irq follows a record's write response since the rise before.

        Responses of records whose job sets no IRQ_STATUS bit do not count.
        An IRQ_ENABLE write since the rise before also counts once any such
        response has come, because only records set IRQ_STATUS bits.
        """
        monitor = self.monitor
        epoch = state["epoch"]
        responses = sorted(b.b_edge for b in records if b.b_edge is not None and id(b) not in state["quiet"])
        enables = [edge for edge, e, offset in monitor.lite_writes if e == epoch and offset == IRQ_ENABLE_OFFSET]
        violations = []
        previous = monitor.epoch_edges[-1] - 1
        for edge, e in monitor.irq_rises:
            if e != epoch:
                continue
            caused = any(previous <= response < edge for response in responses) or (
                any(previous <= enable < edge for enable in enables) and responses and responses[0] < edge)
            if edge > state["mark"] and not caused:
                before = [b for b in records if b.w_edge is not None and b.w_edge < edge]
                last = before[-1] if before else None
                detail = (f", last record {last.address:#x} written at edge {last.w_edge}, response at edge "
                          f"{last.b_edge}") if last else ""
                violations.append(f"irq rose at edge {edge} with no record response since edge {previous}{detail}")
            previous = edge
        return violations

    def inside(self, kind, address, length):
        end = address + BEAT * (length + 1)
        return any(low <= address and end <= high for low, high in self.regions[kind])

    def loose_bytes(self, outcomes):
        """Bytes whose final value the specification leaves open."""
        loose = {}
        for outcome in outcomes:
            if outcome.failed_block is not None:
                d = outcome.desc
                for address, bits in jb.output_image(d, self.config, outcome.failed_block):
                    new = bits.to_bytes(2, "little")
                    for i in range(2):
                        loose.setdefault(address + i, set()).add(new[i])
        return loose

    def check_memory(self, outcomes):
        loose = self.loose_bytes(outcomes)
        blocks = set(self.mem.segs) | set(self.model_mem.blocks)
        mismatches = []
        for base in sorted(blocks):
            seen = bytes(self.mem.read(base, 4096))
            want = self.model_mem.read(base, 4096)
            if seen == want:
                continue
            for i in range(4096):
                if seen[i] == want[i]:
                    continue
                if seen[i] in loose.get(base + i, ()):
                    continue
                mismatches.append((base + i, seen[i], want[i]))
        if mismatches:
            self.describe_mismatches(mismatches, outcomes)
        assert not mismatches, f"{len(mismatches)} memory bytes differ from the model, first at {mismatches[0][0]:#x}"

        # settle the open bytes at the values seen, so a later check holds them fixed
        for address in loose:
            self.model_mem.write(address, self.mem.read(address, 1))

    def describe_mismatches(self, mismatches, outcomes):
        for address, seen, want in mismatches[:16]:
            where = "unknown region"
            for outcome in outcomes:
                d = outcome.desc
                if d is None:
                    continue
                if outcome.slot_addr <= address < outcome.slot_addr + 64:
                    where = f"record of job {outcome.index}"
                for t in range(d.batch):
                    start = d.y_addr + t * d.y_stride
                    if start <= address < start + 2 * d.n:
                        where = f"job {outcome.index} output t={t} n={(address - start) // 2}"
            self.log.error("byte %#x: seen %#04x, model %#04x (%s)", address, seen, want, where)

    def check_reference(self, outcomes, images):
        by_index = {}
        for image in images:
            by_index.setdefault(image.desc.tag, image)
        for outcome in outcomes:
            if outcome.desc is None or not outcome.blocks:
                continue
            image = by_index.get(outcome.desc.tag)
            assert image is not None, f"job {outcome.index}: tag {outcome.desc.tag:#x} is in none of the images checked"
            weights = image.weights
            rows = sum(b.rows for b in outcome.blocks)
            d = outcome.desc
            y = np.zeros((d.batch, rows), dtype=np.uint16)
            for t in range(d.batch):
                raw = self.mem.read((d.y_addr + t * d.y_stride) % 2 ** ADDR_W, 2 * rows)
                y[t] = np.frombuffer(raw, dtype="<u2")
            reference = rf.reference_outputs(weights.head(rows), [t.q for t in outcome.quant],
                                             [float(t.scale) for t in outcome.quant])
            bad = rf.ulp_violations(y, reference)
            if len(bad):
                t, n = bad[0]
                self.log.error("job %d output t=%d n=%d: seen %#06x, float64 %r", outcome.index, t, n,
                               int(y[t, n]), float(reference[t, n]))
            assert len(bad) == 0, f"job {outcome.index}: {len(bad)} outputs more than one ulp from float64"

    async def clear_irq(self):
        await self.write_reg(jb.REG_IRQ_STATUS, 3)
        await ClockCycles(self.dut.clk, 2)
        assert int(self.dut.irq.value) == self.model.irq


def now_cycle():
    return edge_number()


class LiteDriver:
    """Drives s_axil directly, for accesses placed on an exact cycle.

    The AxiLiteMaster must be idle while it is used. Its B and R sinks keep
    BREADY and RREADY high and collect the responses, which are taken from
    their queues here so the master never sees them.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut

    def drive_write(self, offset, value, strobe=0xF):
        dut = self.dut
        dut.s_axil_awaddr.value = offset
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_wvalid.value = 1

    def drive_read(self, offset):
        dut = self.dut
        dut.s_axil_araddr.value = offset
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1

    async def accept(self, write=False, read=False, limit=200):
        """Hold the driven requests until each is accepted, and return the edge numbers."""
        dut = self.dut
        pending = {"aw": write, "w": write, "ar": read}
        accepted = {}
        for _ in range(limit):
            if not any(pending.values()):
                break
            await RisingEdge(dut.clk)
            for channel in [c for c, p in pending.items() if p]:
                if int(getattr(dut, f"s_axil_{channel}ready").value):
                    getattr(dut, f"s_axil_{channel}valid").value = 0
                    pending[channel] = False
                    accepted[channel] = now_cycle()
        assert not any(pending.values()), f"AXI-Lite request not accepted within {limit} cycles: {pending}"
        return accepted

    async def responses(self, writes=0, reads=0, limit=200):
        """Collect write responses and read (data, response) pairs from the master's sinks."""
        b_sink, r_sink = self.tb.axil.write_if.b_channel, self.tb.axil.read_if.r_channel
        for _ in range(limit):
            if b_sink.count() >= writes and r_sink.count() >= reads:
                break
            await RisingEdge(self.dut.clk)
        assert b_sink.count() >= writes, f"{b_sink.count()} of {writes} AXI-Lite write responses"
        assert r_sink.count() >= reads, f"{r_sink.count()} of {reads} AXI-Lite read responses"
        written = [int(b_sink.recv_nowait().bresp) for _ in range(writes)]
        read = []
        for _ in range(reads):
            response = r_sink.recv_nowait()
            read.append((int(response.rdata), int(response.rresp)))
        return written, read

    async def finish(self, write=False, read=False, limit=200):
        """Accept the driven requests and collect their responses."""
        result = {"accepted": await self.accept(write, read, limit)}
        written, read_back = await self.responses(int(write), int(read), limit)
        if write:
            result["write"] = written[0]
        if read:
            result["read"] = read_back[0]
        return result
