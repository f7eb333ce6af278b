import collections

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from port_monitor import PortMonitor

CLOCK_NS = 2
BEAT = 64
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


def edge_number():
    """Clock edges are at odd nanoseconds, so this numbers them 0, 1, 2 and so on."""
    return int(get_sim_time("ns") // CLOCK_NS)


class Burst:
    def __init__(self, rid, address, length, ready_at, number=0):
        self.rid = rid
        self.address = address
        self.length = length
        self.ready_at = ready_at
        self.number = number
        self.sent = 0


class Hold:
    """Withholds R beats around one burst until enough bursts are in flight.

    When the AR of the burst starting at address is accepted, that burst, every
    later one and the last older bursts issued before it are held. Bursts
    issued earlier still return as usual. Once in_flight bursts are outstanding
    and no older burst of its ID is left, or after limit cycles, the hold ends
    and the burst at address sends its first beat before any other beat.
    """

    def __init__(self, address, in_flight=16, older=0, limit=20000):
        self.address = address
        self.in_flight = in_flight
        self.older = older
        self.limit = limit
        self.first = None       # number of the first held burst
        self.target = None
        self.started = None
        self.released = None
        self.expired = False
        self.peak = 0           # most bursts outstanding while held


class WeightPort(PortMonitor):
    """Read-only AXI4 memory on m_axi_w with latency, stalls and reordering.

    Every burst waits latency cycles after its AR. Bursts of one ID return in
    order, and the beat sent in a cycle is picked at random among IDs whose
    head burst is ready, so different IDs reorder and interleave. With spread
    set, ID i waits spread * i extra cycles, which reorders bursts even without
    random picking. RVALID is withheld on a stall fraction of cycles, or with
    stall_per_id set, each ID is withheld on that fraction of cycles on its own
    and a beat goes out whenever one ready ID is not withheld.
    """

    label = "weight port"

    def __init__(self, dut, mem, rng, latency=180, stall=0.1, spread=8, shuffle=True, ar_gap=0.0,
                 stall_per_id=False):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.latency = latency
        self.stall = stall
        self.spread = spread
        self.shuffle = shuffle
        self.ar_gap = ar_gap
        self.stall_per_id = stall_per_id
        self.faults = set()
        self.decerr = set()
        self.hold = None
        self.queues = collections.defaultdict(collections.deque)
        self.cycle = 0
        self.current = None
        self.violations = []
        self.bursts = []
        self.beats = 0
        self.window = None
        self.last_stalled = False
        self.last_starved = False
        self.error_beats = []
        self.error_bursts = []
        self.ar_edges = []
        self.last_beat_edges = {}  # burst number: edge of its last beat
        self.reordered = 0      # bursts whose first beat left before an older burst had finished
        self.interleaved = 0    # beats sent while another burst was part way through
        self.last_beat_edge = None
        self.driven = {}
        self._idle()
        self.task = cocotb.start_soon(self._run())

    def _drive(self, signal, value):
        # A write costs a simulator call, so unchanged control values are not written again
        if self.driven.get(signal) != value:
            self.driven[signal] = value
            signal.value = value

    def _idle(self):
        dut = self.dut
        for signal in (dut.m_axi_w_arready, dut.m_axi_w_rvalid, dut.m_axi_w_rid, dut.m_axi_w_rdata,
                       dut.m_axi_w_rresp, dut.m_axi_w_rlast):
            self.driven[signal] = 0
            signal.value = 0

    def flush(self):
        """Drop every outstanding burst, as a reset of the memory side does."""
        self.queues.clear()
        self.current = None

    def open_window(self):
        """Start counting port cycles for a measurement."""
        self.window = {"cycles": 0, "beats": 0, "stalls": 0, "starved": 0, "pending_starved": 0, "first": None}

    def close_window(self):
        window, self.window = self.window, None
        del window["pending_starved"]
        return window

    def _count(self, transferred, stalled, starved):
        w = self.window
        if w is None:
            return
        w["cycles"] += 1
        if transferred:
            w["beats"] += 1
            if w["first"] is None:
                w["first"] = w["cycles"]
            # idle cycles count as engine-caused only between two beats
            w["starved"] += w["pending_starved"]
            w["pending_starved"] = 0
        elif stalled:
            w["stalls"] += 1
        elif starved and w["first"] is not None:
            w["pending_starved"] += 1

    def outstanding(self):
        return sum(len(q) for q in self.queues.values())

    def _check_ar(self, address, length, size, burst):
        first = address
        last = address + BEAT * (length + 1) - 1
        if size != 6 or burst != 1:
            self._violate(f"AR {address:#x}: size {size} burst {burst}")
        if address % BEAT:
            self._violate(f"AR {address:#x}: not beat aligned")
        if first >> 10 != last >> 10:
            self._violate(f"AR {address:#x} len {length}: crosses a 1 KiB boundary")

    def _note_order(self, burst):
        others = [b for q in self.queues.values() for b in q if b is not burst]
        if burst.sent == 0 and any(b.number < burst.number for b in others):
            self.reordered += 1
        if any(b.sent for b in others):
            self.interleaved += 1

    def _pick(self, withheld=()):
        ready = [rid for rid, q in self.queues.items()
                 if q and q[0].ready_at <= self.cycle and rid not in withheld]
        hold = self.hold
        if hold is not None and hold.first is not None:
            if hold.released is None:
                hold.peak = max(hold.peak, self.outstanding())
                queue = self.queues[hold.target.rid]
                leading = bool(queue) and queue[0] is hold.target
                full = leading and self.outstanding() >= hold.in_flight
                if full or self.cycle - hold.started > hold.limit:
                    hold.released = self.cycle
                    hold.expired = not full
                else:
                    ready = [rid for rid in ready if self.queues[rid][0].number < hold.first]
            if hold.released is not None and hold.target.sent == 0:
                # until the held burst has sent its first beat, only its own ID may send
                ready = [rid for rid in ready if rid == hold.target.rid]
        if not ready:
            return None
        if self.shuffle:
            return ready[int(self.rng.integers(0, len(ready)))]
        return min(ready, key=lambda rid: self.queues[rid][0].ready_at)

    async def _run(self):
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        arvalid, arready = dut.m_axi_w_arvalid, dut.m_axi_w_arready
        rready, rvalid = dut.m_axi_w_rready, dut.m_axi_w_rvalid
        rid_out, rdata, rresp, rlast = dut.m_axi_w_rid, dut.m_axi_w_rdata, dut.m_axi_w_rresp, dut.m_axi_w_rlast
        while True:
            await clock_edge
            self.cycle += 1
            if not int(rst_n.value):
                self.flush()
                self._idle()
                continue

            # SAMPLE
            if self.driven[arready] and int(arvalid.value):
                rid = int(dut.m_axi_w_arid.value)
                address = int(dut.m_axi_w_araddr.value)
                length = int(dut.m_axi_w_arlen.value)
                self._check_ar(address, length, int(dut.m_axi_w_arsize.value), int(dut.m_axi_w_arburst.value))
                delay = self.latency + self.spread * rid
                burst = Burst(rid, address, length, self.cycle + delay, len(self.bursts))
                self.queues[rid].append(burst)
                self.bursts.append((rid, address, length, self.cycle))
                self.ar_edges.append(edge_number())
                hold = self.hold
                if hold is not None and hold.first is None and address == hold.address:
                    hold.first = burst.number - hold.older
                    hold.target = burst
                    hold.started = self.cycle

            ready = int(rready.value)
            if not ready and self.outstanding():
                self._violate(f"cycle {self.cycle}: RREADY low with reads outstanding")
            transferred = self.current is not None and self.driven[rvalid] and ready
            if transferred:
                burst = self.current
                self._note_order(burst)
                burst.sent += 1
                self.beats += 1
                self.last_beat_edge = edge_number()
                if burst.sent > burst.length:
                    self.queues[burst.rid].popleft()
                    self.last_beat_edges[burst.number] = self.last_beat_edge
                self.current = None
            self._count(transferred, self.last_stalled, self.last_starved)

            # DRIVE
            self._drive(arready, int(self.rng.random() >= self.ar_gap))
            self.last_stalled = False
            self.last_starved = False
            if self.current is None and self.stall_per_id:
                withheld = {rid for rid in range(4) if self.rng.random() < self.stall}
                rid = self._pick(withheld)
                if rid is not None:
                    self.current = self.queues[rid][0]
                elif self._pick() is not None:
                    self.last_stalled = True
                else:
                    self.last_starved = True
            elif self.current is None:
                if self.rng.random() < self.stall:
                    self.last_stalled = True
                else:
                    rid = self._pick()
                    if rid is None:
                        self.last_starved = True
                    else:
                        self.current = self.queues[rid][0]
            if self.current is None:
                self._drive(rvalid, 0)
                continue
            burst = self.current
            address = burst.address + BEAT * burst.sent
            resp = RESP_OKAY
            if address in self.decerr:
                resp = RESP_DECERR
            elif address in self.faults:
                resp = RESP_SLVERR
            if resp != RESP_OKAY and (not self.error_beats or self.error_beats[-1][0] != address):
                self.error_beats.append((address, self.outstanding()))
                in_flight = [(b.number, b.address) for q in self.queues.values() for b in q]
                self.error_bursts.append((address, burst.number, edge_number(), sorted(in_flight)))
            self._drive(rid_out, burst.rid)
            rdata.value = int.from_bytes(self.mem.read(address, BEAT), "little")
            self._drive(rresp, resp)
            self._drive(rlast, int(burst.sent == burst.length))
            self._drive(rvalid, 1)
