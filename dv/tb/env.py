import collections
import logging

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Edge, FallingEdge, First, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.sparse_memory import SparseMemory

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


class DataPortMonitor:
    """Records m_axi_d bursts and checks the rules the engine must keep."""

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.writes = []
        self.reads = []
        self.events = []  # (edge, "AR" or "AW", id, address, len)
        self.error_responses = []  # (edge, "R" or "B", id, resp)
        self.task = cocotb.start_soon(self._run())

    def _check(self, kind, rid, address, length, size, burst):
        last = address + BEAT * (length + 1) - 1
        if size != 6 or burst != 1:
            self.violations.append(f"{kind} {address:#x}: size {size} burst {burst}")
        if address % BEAT:
            self.violations.append(f"{kind} {address:#x}: not beat aligned")
        if address >> 12 != last >> 12:
            self.violations.append(f"{kind} {address:#x} len {length}: crosses a 4 KiB boundary")

    async def _run(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        awvalid, arvalid, rvalid, bvalid = dut.m_axi_d_awvalid, dut.m_axi_d_arvalid, dut.m_axi_d_rvalid, dut.m_axi_d_bvalid
        while True:
            await clock_edge
            if not int(rst_n.value):
                continue
            if int(awvalid.value) and int(dut.m_axi_d_awready.value):
                entry = (int(dut.m_axi_d_awid.value), int(dut.m_axi_d_awaddr.value), int(dut.m_axi_d_awlen.value))
                self._check("AW", *entry, int(dut.m_axi_d_awsize.value), int(dut.m_axi_d_awburst.value))
                self.writes.append(entry)
                self.events.append((now_cycle(), "AW") + entry)
            if int(arvalid.value) and int(dut.m_axi_d_arready.value):
                entry = (int(dut.m_axi_d_arid.value), int(dut.m_axi_d_araddr.value), int(dut.m_axi_d_arlen.value))
                self._check("AR", *entry, int(dut.m_axi_d_arsize.value), int(dut.m_axi_d_arburst.value))
                self.reads.append(entry)
                self.events.append((now_cycle(), "AR") + entry)
            if int(rvalid.value) and int(dut.m_axi_d_rready.value) and int(dut.m_axi_d_rresp.value):
                self.error_responses.append((now_cycle(), "R", int(dut.m_axi_d_rid.value),
                                             int(dut.m_axi_d_rresp.value)))
            if int(bvalid.value) and int(dut.m_axi_d_bready.value) and int(dut.m_axi_d_bresp.value):
                self.error_responses.append((now_cycle(), "B", int(dut.m_axi_d_bid.value),
                                             int(dut.m_axi_d_bresp.value)))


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

    def apply_backpressure(self, fraction):
        rng = self.rng
        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
                        self.ram.read_if.ar_channel, self.ram.read_if.r_channel,
                        self.axil.write_if.aw_channel, self.axil.write_if.w_channel, self.axil.write_if.b_channel,
                        self.axil.read_if.ar_channel, self.axil.read_if.r_channel):
            channel.set_pause_generator(pause_generator(rng, fraction))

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
        """Write a register on the block and in the model, and compare responses."""
        data = value.to_bytes(4, "little")
        lanes = [i for i in range(4) if strobe >> i & 1]
        start, stop = lanes[0], lanes[-1] + 1
        assert lanes == list(range(start, stop)), "strobe must be one run of lanes"
        response = await with_timeout(self.axil.write(offset + start, data[start:stop]),
                                      REG_CYCLES * CLOCK_NS, "ns")
        want = self.model.write(offset, value, strobe)
        if expect is not None:
            assert want == expect, f"model answers {want} to write {offset:#x}"
        assert int(response.resp) == want, f"write {offset:#x}={value:#x}: resp {int(response.resp)}, model {want}"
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
        self.check_protocol()
        self.check_memory(outcomes)
        self.check_reference(outcomes, images)
        await self.check_registers()

    def check_protocol(self):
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
        assert not violations, "protocol: " + "; ".join(violations[:5])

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
            if not outcome.tag_known:
                for i in range(4, 8):
                    loose[outcome.slot_addr + i] = None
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
                allowed = loose.get(base + i, ())
                if allowed is None or seen[i] in allowed:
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
            if image is None:
                continue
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
