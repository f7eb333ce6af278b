import collections

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env import now_cycle, pause_generator
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st
from test_errors import check_nothing_written, fail_second_read, forbidden_outputs
from test_top import RING_BASE, RING_SLOTS, expect_codes, first_cycle, full_job, resume_and_check, start

BEAT = 64
QUANTIZE_BUFFER = {96: 512, 24: 256}  # beats the activation unit holds for its quantize pass
READ_PACE = 0.9       # share of cycles on which the data port withholds RVALID in a quantize pass
WEIGHT_QUIET = 400    # cycles the weight port must stand still before the activation error


def quantize_room(tb):
    """Quantize beats reserved beyond which a further 16-beat read must wait."""
    return QUANTIZE_BUFFER[tb.config.lanes] - 16


def token_beats(desc):
    return -(-2 * desc.k // BEAT)


class ActivationReads:
    """Follows the activation reads (ID 1) of m_axi_d beat by beat for one job.

    A beat read for the second time belongs to the quantize pass. The data
    port returns ID 1 in request order, so each R beat belongs to the oldest
    beat still outstanding. Outstanding quantize beats are counted from the
    ARs before an edge and the R beats up to and including it, which is a
    lower bound on the beats the quantize buffer has reserved.
    """

    def __init__(self, dut, desc, on_quantize=None, on_error=None):
        self.dut = dut
        self.desc = desc
        self.on_quantize = on_quantize
        self.on_error = on_error
        self.reads = collections.Counter()
        self.pending = collections.deque()    # (address, second pass) of every beat requested
        self.bursts = collections.deque()     # beats left of every burst requested
        self.quantize_requested = 0
        self.quantize_returned = 0
        self.peak = 0
        self.peak_edge = None
        self.peak_bursts = 0
        self.errors = []                      # (edge, address, quantize beats outstanding, what on_error returned)
        self.task = cocotb.start_soon(self._run())

    def inside(self, address):
        d = self.desc
        offset = address - d.x_addr
        return 0 <= offset < d.batch * d.x_stride and offset % d.x_stride < BEAT * token_beats(d)

    async def _run(self):
        dut = self.dut
        rvalid, arvalid = dut.m_axi_d_rvalid, dut.m_axi_d_arvalid
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            requested = self.quantize_requested
            if int(rvalid.value) and int(dut.m_axi_d_rready.value) and int(dut.m_axi_d_rid.value) == 1:
                address, second = self.pending.popleft()
                self.quantize_returned += second
                self.bursts[0] -= 1
                if not self.bursts[0]:
                    self.bursts.popleft()
                if int(dut.m_axi_d_rresp.value):
                    self.errors.append((now_cycle(), address, requested - self.quantize_returned,
                                        self.on_error() if self.on_error else None))
            outstanding = requested - self.quantize_returned
            if outstanding > self.peak:
                self.peak, self.peak_edge = outstanding, now_cycle()
            if int(arvalid.value) and int(dut.m_axi_d_arready.value) and int(dut.m_axi_d_arid.value) == 1:
                address = int(dut.m_axi_d_araddr.value)
                beats = int(dut.m_axi_d_arlen.value) + 1
                self.bursts.append(beats)
                self.peak_bursts = max(self.peak_bursts, len(self.bursts))
                for beat in range(address, address + BEAT * beats, BEAT):
                    second = False
                    if self.inside(beat):
                        self.reads[beat] += 1
                        second = self.reads[beat] == 2
                    self.quantize_requested += second
                    self.pending.append((beat, second))
                if self.quantize_requested and self.on_quantize:
                    self.on_quantize()
                    self.on_quantize = None


class PacedDataPort:
    """Lets the data-port RAM take every AR at once, and withholds RVALID on a share of cycles while paced.

    The RAM then holds the read data of every burst requested, so the
    activation unit can keep as many quantize reads outstanding as its room
    allows while the beats come back slowly.
    """

    def __init__(self, tb):
        self.rng = tb.rng
        self.channel = tb.ram.read_if.r_channel
        self.limit = self.channel.queue_occupancy_limit
        self.channel.queue_occupancy_limit = -1

    def pace(self, fraction=READ_PACE):
        self.channel.set_pause_generator(pause_generator(self.rng, fraction))

    def release(self):
        self.channel.clear_pause_generator()
        self.channel.pause = False

    def restore(self):
        self.release()
        self.channel.queue_occupancy_limit = self.limit


def buffer_job(tb, n):
    """One token of 512 activation beats."""
    return tb.factory.make(n, 16384, pk.PACK_2BIT, st.SCALE_ROW)


# RESET DURING THE ERROR DRAIN

DRAIN_HOLD = 400      # cycles every weight beat is withheld after the faulted one

# A quantize read of the 24-lane engine can wait for room while 16 beats are
# quantized (64 cycles), so only a longer silence of the next job's reads
# shows the flush request.
AR_SILENCE = 100
DRAIN_POINTS = (("held", 180), ("held", 270), ("held", 360), ("returning", 160), ("returning", 32),
                ("returning", 2))


def burst_beats_left(wport):
    return sum(burst.length + 1 - burst.sent for queue in wport.queues.values() for burst in queue)


async def drain_trial(tb, stage, mark):
    """One failing job and the job behind it, then a reset at one point of the drain.

    SLVERR on the first beat of the stream is the job's only error, so the
    sequencer requests its flush as soon as the beat reaches the decoder and
    the job's activations have passed. The weight port withholds every beat
    for DRAIN_HOLD cycles after it and then returns the rest, so the drain
    cannot end while bursts are out. The next job's activation reads stop at
    the flush request, which is how the ports show it. No output of either
    job may be written before the reset.
    """
    dut = tb.dut
    failing = tb.factory.make(256, 384)
    following = tb.factory.make(8, 4096, batch=4)
    tb.add_fault("w_read", failing.desc.w_addr)
    forbidden = []
    for image in (failing, following):
        tb.place(image)
        forbidden += forbidden_outputs(tb, image)
    slot = tb.model.slot_address(tb.model.head)
    events = len(tb.monitor.events)
    await tb.write_reg(jb.REG_RING_HEAD, tb.write_descriptors([failing, following]))

    errors = len(tb.wport.error_beats)
    fault = await first_cycle(dut, lambda: len(tb.wport.error_beats) > errors, 20000)
    assert fault is not None, "the faulted weight beat was never sent"
    stall = tb.wport.stall
    tb.wport.stall = 1.0
    if stage == "held":
        await ClockCycles(dut.clk, mark)
    else:
        await ClockCycles(dut.clk, DRAIN_HOLD)
        tb.wport.stall = stall
        seen = await first_cycle(dut, lambda: burst_beats_left(tb.wport) <= mark, 20000)
        assert seen is not None, f"weight beats still out after the hold: {burst_beats_left(tb.wport)}"

    # the drain as the ports show it
    edge = now_cycle()
    d = following.desc
    low, high = d.x_addr, d.x_addr + d.batch * d.x_stride
    reads = [(e, length + 1) for e, kind, rid, address, length in tb.monitor.events[events:]
             if kind == "AR" and rid == 1 and low <= address < high]
    records = [e for e, kind, _, address, _ in tb.monitor.events[events:] if kind == "AW" and address == slot]
    beats_left = burst_beats_left(tb.wport)
    tb.log.info("%s %d: reset %d cycles after the faulted beat with %d weight beats out, next job read %d of %d "
                "activation beats, the last %s cycles before", stage, mark, edge - fault, beats_left,
                sum(beats for _, beats in reads), 2 * d.batch * token_beats(d),
                edge - reads[-1][0] if reads else None)
    check_nothing_written(tb, forbidden, events)
    assert reads, "the next job read no activations before the reset"
    assert sum(beats for _, beats in reads) < 2 * d.batch * token_beats(d), "the next job read all its activations"
    assert edge - reads[-1][0] >= AR_SILENCE, \
        f"the next job read activations {edge - reads[-1][0]} cycles before the reset, so no flush was requested"
    assert beats_left > 0, "every weight burst had returned, so the drain may have ended"
    assert not records, "the error record was written before the reset"

    await tb.reset()
    tb.wport.stall = stall
    await tb.restart(RING_BASE, RING_SLOTS)
    outcomes = await tb.run_jobs([tb.factory.make(40, 512, pk.PACK_3OF4)])
    expect_codes(outcomes, [0])
    return edge - fault


@cocotb.test()
async def test_reset_drain_sweep(dut):
    """Resets swept across the drain after a weight SLVERR, each followed by a check of the block.

    Three resets come while the weight port still withholds the beats after
    the faulted one, and three while the last bursts return. After each the
    registers must read as after reset and a new job must be correct.
    """
    tb = await start(dut, 211)
    offsets = []
    for stage, mark in DRAIN_POINTS:
        offsets.append(await drain_trial(tb, stage, mark))
    tb.log.info("resets %s cycles after the faulted beat", offsets)


# FULL QUANTIZE BUFFER

@cocotb.test()
async def test_quantize_buffer_full(dut):
    """Quantize reads outstanding past the room of the activation unit's buffer, then the job's outputs.

    The data port takes every AR at once and, from the first quantize read,
    withholds RVALID on READ_PACE of cycles, so the quantize reads of a
    512-beat token stay outstanding. Each reserves its room, and more than
    quantize_room(tb) of them outstanding means that the next 16-beat read
    waits for room. Eight rows keep the weight stream short.
    """
    tb = await start(dut, 212)
    port = PacedDataPort(tb)
    image = buffer_job(tb, 8)
    reads = ActivationReads(dut, image.desc, on_quantize=port.pace)
    outcomes = await tb.run_jobs([image])
    reads.task.cancel()
    port.restore()
    expect_codes(outcomes, [0])
    room = quantize_room(tb)
    tb.log.info("at most %d quantize beats outstanding (edge %s), at most %d activation bursts, room %d",
                reads.peak, reads.peak_edge, reads.peak_bursts, room)
    assert reads.peak > room, \
        f"at most {reads.peak} quantize beats outstanding in at most {reads.peak_bursts} bursts, " \
        f"so no quantize read waited for room (more than {room} needed)"


# ACTIVATION ERROR WITH BOTH BUFFERS FULL

@cocotb.test()
async def test_error_abort_full_buffers_paced(dut):
    """SLVERR on a quantize beat while the decoder is held and the quantize reads fill their room.

    The data port is paced as in test_quantize_buffer_full until the error
    response. The job has one token, so the array waits for its tables, and
    its weight stream (64 rows) is longer than the weight fetch and the
    decoder can hold. At the error response the ports must show both sides
    full:

    - Weight side: no weight burst requested, outstanding or returning for
      WEIGHT_QUIET cycles, with the stream not wholly requested. The fetch
      had no room, so the decoder's input buffer was not taking beats.
    - Activation side: more than quantize_room(tb) quantize beats outstanding.

    The error must be reported as the specification gives it, and after
    RESUME a job with B * K = 65,536 must run.
    """
    tb = await start(dut, 213, w_spread=0, w_shuffle=False)
    port = PacedDataPort(tb)
    image = buffer_job(tb, 64)
    d = image.desc
    beat = d.x_addr + BEAT * 120
    fetched, restore = fail_second_read(tb, beat)

    def at_error():
        """The weight port's state at the error response. The drain then runs unpaced."""
        port.release()
        wport = tb.wport
        requested = sum(BEAT * (length + 1) for _, address, length, _ in wport.bursts
                        if d.w_addr <= address < d.w_addr + d.w_len)
        last_move = max(wport.ar_edges[-1] if wport.ar_edges else 0, wport.last_beat_edge or 0)
        return requested, wport.outstanding(), last_move

    reads = ActivationReads(dut, d, on_quantize=port.pace, on_error=at_error)
    full = full_job(tb, 0)
    outcomes = await tb.run_jobs([image, full])
    reads.task.cancel()
    restore()
    port.restore()
    expect_codes(outcomes, [jb.ERR_X_READ])
    failed = outcomes[0]
    assert failed.location == beat, f"model location {failed.location:#x}, test expects {beat:#x}"
    assert not failed.blocks, f"row blocks written before the activation error: {failed.blocks}"
    assert len(fetched) >= 2, f"the faulted beat was read {len(fetched)} times"
    assert len(reads.errors) == 1, f"activation error responses: {reads.errors}"
    edge, address, outstanding, (requested, weight_out, last_move) = reads.errors[0]
    assert address == beat, f"error response on {address:#x}, fault at {beat:#x}"
    quiet = edge - last_move

    tb.clear_faults()
    outcomes = await resume_and_check(tb, [full])
    expect_codes(outcomes, [0])

    room = quantize_room(tb)
    tb.log.info("error response at edge %d: weight port still for %d cycles with %d bursts out and %d of %d stream "
                "bytes requested, %d quantize beats outstanding (room %d), at most %d in the job", edge, quiet,
                weight_out, requested, d.w_len, outstanding, room, reads.peak)
    assert requested < d.w_len, "the whole weight stream was requested before the error"
    assert weight_out == 0 and quiet >= WEIGHT_QUIET, \
        f"the weight port moved {quiet} cycles before the error response with {weight_out} bursts out"
    assert outstanding > room, \
        f"{outstanding} quantize beats outstanding at the error response (at most {reads.peak} in the job, " \
        f"{reads.peak_bursts} bursts), so the quantize buffer was not full (more than {room} needed)"
