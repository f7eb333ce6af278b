import dataclasses
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from env import Testbench
from prs_model import build as bd
from prs_model import job as jb
from prs_model import packing as pk
from prs_model import stream as st
from test_errors import field_cases, image_tiles, poison, set_scale, stream_byte
from test_top import RING_BASE, resume_and_check

# PRS_RANDOM_JOBS sets the length of a run
JOBS = int(os.environ.get("PRS_RANDOM_JOBS", "24"))
ERROR_SHARE = 0.12
FENCE_SHARE = 0.15
IRQ_SHARE = 0.5
SPLIT_SHARE = 0.3

# Cost limit of a job in 24-lane cycles as estimated by job_cost. A job of
# N = 32,769 or more takes about 300,000 cycles at 24 lanes, so at most one
# such job is drawn, in HUGE_SHARE of the runs.
JOB_COST = 60000
HUGE_SHARE = 0.25

K_EDGES = (128, 129, 130, 131, 191, 255, 257, 383, 384, 385, 386, 511, 513, 767, 768, 769, 1151, 1153)
K_LARGE = (32768, 32767, 32641, 32513, 21845, 16448, 16385, 13107)
N_SMALL = (1, 1, 2, 3, 5, 7, 23, 25, 47, 95, 97, 191, 193)
N_BLOCK = (255, 256, 257, 383, 511, 512, 513, 767, 769)
N_HUGE = (65536, 65535, 32769)
FULL_SHAPES = ((2, 32768), (4, 16384), (8, 8192), (3, 21845), (5, 13107), (6, 10922), (7, 9362))
SCALE_RANGES = ((-8, 0), (-8, 0), (-8, 0), (-20, 20), (-127, -115))
TOKEN_KINDS = ("normal", "normal", "normal", "normal", "sparse", "mixed", "zero")

ERROR_KINDS = ("descriptor read", "field", "activation read", "activation value", "weight read", "code",
               "scale", "short", "long", "output write", "record write", "residual index", "residual value")
ERROR_CODES = {
    "descriptor read": jb.ERR_DESC_READ, "activation read": jb.ERR_X_READ,
    "activation value": jb.ERR_X_NONFINITE, "weight read": jb.ERR_W_READ, "code": jb.ERR_W_CODE,
    "scale": jb.ERR_W_SCALE, "short": jb.ERR_W_SHORT, "long": jb.ERR_W_LONG, "output write": jb.ERR_Y_WRITE,
    "record write": jb.ERR_REC_WRITE, "residual index": jb.ERR_W_RES_INDEX, "residual value": jb.ERR_W_RES_NAN,
}


@dataclasses.dataclass
class Plan:
    n: int
    k: int
    batch: int
    packing: int
    scale: int
    flags: int
    scale_range: tuple
    tokens: tuple
    residuals: dict = None
    chained: bool = False   # activations are the previous job's outputs
    error: str = None


@dataclasses.dataclass
class PortKnobs:
    w_latency: int
    w_stall: float
    stall_per_id: bool
    spread: int
    shuffle: bool
    ar_gap: float
    backpressure: float
    b_latency: int
    split: int              # jobs before the second doorbell, 0 for one doorbell
    gap: int                # cycles between the two doorbells


def draw(rng, values):
    return values[int(rng.integers(0, len(values)))]


def job_cost(n, k, batch, packing):
    """Rough cycles of a job at 24 lanes: weight beats, array passes and activation beats at four cycles each."""
    beats = st.ceil_div(n * st.ceil_div(k, 4), pk.GROUPS_PER_BEAT[packing])
    array = batch * n * st.ceil_div(k, st.SLICE_K)
    activations = 2 * batch * st.ceil_div(2 * k, 64)
    return 4 * (beats + array + activations) + 1500


# JOB PLAN

def draw_shape(rng, full):
    """(N, K, batch) biased to the ends of each range."""
    if full:
        batch, k = draw(rng, FULL_SHAPES)
        return int(rng.integers(1, 41)), k, batch
    pick = rng.random()
    if pick < 0.30:
        k = draw(rng, K_EDGES)
    elif pick < 0.40:
        k = draw(rng, K_LARGE)
    else:
        k = int(rng.integers(128, 3001))
    pick = rng.random()
    if pick < 0.35:
        n = draw(rng, N_SMALL)
    elif pick < 0.60:
        n = draw(rng, N_BLOCK)
    else:
        n = int(rng.integers(1, 701))
    batch = min(int(rng.integers(1, jb.MAX_BATCH + 1)), jb.SPAD_BYTES // k)
    return n, k, batch


def fit(n, k, batch, packing):
    """Cut the batch, then N, until the job fits JOB_COST."""
    while batch > 1 and job_cost(n, k, batch, packing) > JOB_COST:
        batch -= 1
    while n > 1 and job_cost(n, k, batch, packing) > JOB_COST:
        n = max(1, n * 2 // 3)
    return n, batch


def plan_jobs(rng, count, build_r):
    plans = []
    packing = draw(rng, pk.PACKINGS)
    for _ in range(count):
        after_error = bool(plans) and plans[-1].error is not None
        full = rng.random() < (0.5 if after_error else 0.06)
        n, k, batch = draw_shape(rng, full)
        # the packing changes between most jobs
        if rng.random() < 0.8:
            packing = draw(rng, [p for p in pk.PACKINGS if p != packing])
        n, batch = fit(n, k, batch, packing)
        flags = jb.FLAG_IRQ if rng.random() < IRQ_SHARE else 0
        if rng.random() < FENCE_SHARE:
            flags |= jb.FLAG_FENCE
        residuals = None
        if build_r:
            if rng.random() < 0.5:
                flags |= jb.FLAG_AFFINE
            if rng.random() < 0.5:
                flags |= jb.FLAG_RESIDUALS
                residuals = {"fill": float(draw(rng, (0.1, 0.5, 1.0))), "tail": 0.3, "duplicate": 0.2}
        plan = Plan(n=n, k=k, batch=batch, packing=packing, scale=draw(rng, st.SCALE_MODES), flags=flags,
                    scale_range=draw(rng, SCALE_RANGES),
                    tokens=tuple(draw(rng, TOKEN_KINDS) for _ in range(batch)), residuals=residuals)

        # a FENCE job may read the outputs of the error-free job before it, with K and the batch cut to fit them
        previous = plans[-1] if plans else None
        if (flags & jb.FLAG_FENCE and previous is not None and previous.error is None
                and previous.n >= jb.MIN_K and rng.random() < 0.6):
            plan.chained = True
            if plan.k > previous.n:
                plan.k = int(rng.integers(jb.MIN_K, min(previous.n, jb.MAX_K) + 1))
            plan.batch = min(plan.batch, previous.batch)
            plan.tokens = plan.tokens[:plan.batch]
        if rng.random() < ERROR_SHARE:
            plan.error = draw_error(rng, plan, build_r)
        plans.append(plan)

    # every run carries at least one error and one FENCE job, and no job reads the outputs of a failing one
    if not any(p.error for p in plans):
        index = count // 2
        while index + 1 < count and plans[index + 1].chained:
            index += 1
        plans[index].error = draw_error(rng, plans[index], build_r)
    if not any(p.flags & jb.FLAG_FENCE for p in plans):
        plans[count // 3].flags |= jb.FLAG_FENCE

    # one job at the top of the N range, where neither it nor the job after it reads earlier outputs
    if rng.random() < HUGE_SHARE:
        free = [i for i in range(count) if not plans[i].chained and (i + 1 == count or not plans[i + 1].chained)]
        plan = plans[draw(rng, free)]
        plan.n, plan.k, plan.batch = draw(rng, N_HUGE), draw(rng, (128, 129)), 1
        plan.tokens = plan.tokens[:1]
        if plan.error is not None and not error_applies(plan.error, plan, build_r):
            plan.error = draw_error(rng, plan, build_r)

    # residual errors are two kinds of thirteen, so in build R one is placed in every run that has residuals
    if build_r and not any(p.error and p.error.startswith("residual") for p in plans):
        free = [i for i in range(count) if plans[i].error is None and plans[i].flags & jb.FLAG_RESIDUALS
                and (i + 1 == count or not plans[i + 1].chained)]
        if free:
            plans[draw(rng, free)].error = draw(rng, ("residual index", "residual value"))
    return plans


def draw_error(rng, plan, build_r):
    kinds = [kind for kind in ERROR_KINDS if error_applies(kind, plan, build_r)]
    return draw(rng, kinds)


def error_applies(kind, plan, build_r):
    if kind == "activation value":
        return not plan.chained
    if kind == "code":
        return plan.packing != pk.PACK_3OF4
    if kind.startswith("residual"):
        return bool(build_r and plan.flags & jb.FLAG_RESIDUALS)
    return True


def draw_knobs(rng, jobs, with_b_delay):
    split = int(rng.integers(1, jobs)) if jobs > 1 and rng.random() < SPLIT_SHARE else 0
    return PortKnobs(
        w_latency=int(draw(rng, (1, 8, 60, 180, 180, 400))),
        w_stall=float(draw(rng, (0.0, 0.1, 0.1, 0.3, 0.6))),
        stall_per_id=bool(rng.random() < 0.3),
        spread=int(draw(rng, (0, 8, 8, 40))),
        shuffle=bool(rng.random() < 0.7),
        ar_gap=float(draw(rng, (0.0, 0.0, 0.1, 0.5))),
        backpressure=float(draw(rng, (0.0, 0.0, 0.1, 0.3))),
        b_latency=int(draw(rng, (0, 0, 30, 200))) if with_b_delay else 0,
        split=split,
        gap=int(rng.integers(0, 3000)),
    )


# IMAGES AND ERRORS

def make_image(tb, plan, previous):
    inputs_at = None
    if plan.chained:
        d = previous.desc
        inputs_at = (d.y_addr, d.y_stride)
    low, high = plan.scale_range
    return tb.factory.make(plan.n, plan.k, plan.packing, plan.scale, batch=plan.batch, flags=plan.flags,
                           act_kinds=list(plan.tokens), low_exp=low, high_exp=high, inputs_at=inputs_at,
                           residuals=plan.residuals)


def plant_error(tb, rng, image, kind, slot):
    """Plant one error of a kind in a job.

    Returns its description, the faults it needs as (set, address, decerr)
    and the code the job must end with.
    """
    d = image.desc
    code = ERROR_CODES.get(kind)
    decerr = bool(rng.integers(0, 2))
    tiles = image_tiles(image)
    beats = len(image.stream) // 64
    if kind == "descriptor read":
        return f"read error on slot {slot:#x}", [("d_read", slot, decerr)], code
    if kind == "record write":
        return f"write error on slot {slot:#x}", [("write", slot, decerr)], code
    if kind == "field":
        return plant_field(tb, rng, image)
    if kind == "activation read":
        t, beat = int(rng.integers(0, d.batch)), int(rng.integers(0, st.ceil_div(2 * d.k, 64)))
        address = d.x_addr + t * d.x_stride + 64 * beat
        return f"read error on token {t} beat {beat}", [("d_read", address, decerr)], code
    if kind == "activation value":
        t, k = int(rng.integers(0, d.batch)), int(rng.integers(0, d.k))
        bits = int(rng.integers(0, 2)) << 15 | 0x7F80 | int(draw(rng, (0, 1, 0x40, 0x7F)))
        image.tokens[t][k] = bits
        return f"value {bits:#06x} at token {t} element {k}", [], code
    if kind == "weight read":
        beat = int(rng.integers(0, beats))
        return f"read error on stream beat {beat}", [("w_read", d.w_addr + 64 * beat, decerr)], code
    if kind == "code":
        index = int(rng.integers(0, len(tiles)))
        tile = tiles[index]
        group = int(rng.integers(0, tile.rows * tile.groups))
        offset = stream_byte(image, index, group)
        if d.packing == pk.PACK_2BIT:
            value = image.stream[offset] | 3 << 2 * int(rng.integers(0, 4))
        else:
            value = int(rng.integers(243, 256))
        poison(image, offset, value)
        return f"byte {value:#04x} at stream offset {offset:#x} (block {tile.block} slice {tile.slice})", [], code
    if kind == "scale":
        index = draw(rng, [i for i, t in enumerate(tiles) if t.entries])
        tile = tiles[index]
        entry = int(rng.integers(0, tile.entries))
        bits = int(rng.integers(0, 2)) << 15 | 0x7F80 | int(draw(rng, (0, 1, 0x7F)))
        offset = set_scale(image, index, entry, bits)
        return f"scale {bits:#06x} at stream offset {offset:#x} (block {tile.block} slice {tile.slice})", [], code
    if kind == "short" and beats > 1:
        d.w_len = 64 * int(rng.integers(1, beats))
        return f"W_LEN {d.w_len:#x} for {beats} beats", [], code
    if kind in ("short", "long"):
        d.w_len = len(image.stream) + 64 * int(rng.integers(1, 5))
        return f"W_LEN {d.w_len:#x} for {beats} beats", [], jb.ERR_W_LONG
    if kind == "output write":
        t, row = int(rng.integers(0, d.batch)), int(rng.integers(0, d.n))
        address = (d.y_addr + t * d.y_stride + 2 * row) & ~63
        return f"write error on token {t} row {row}", [("write", address, decerr)], code
    return plant_residual(tb, rng, image, kind, tiles), [], code


def plant_field(tb, rng, image):
    """One bad descriptor field, drawn among the cases of the directed tests that fail on this job."""
    cases = field_cases(tb.config.build_r)
    while True:
        name, edit, code, offset = draw(rng, cases)
        trial = dataclasses.replace(image.desc)
        edit(trial)
        if jb.check_descriptor(trial, tb.config) == (code, offset):
            edit(image.desc)
            return f"descriptor {name}", [], code


def plant_residual(tb, rng, image, kind, tiles):
    tile = draw(rng, tiles)
    row, entry = int(rng.integers(0, tile.rows)), int(rng.integers(0, st.RESIDUAL_ENTRIES))
    value = int(draw(rng, (0x38, 0xB0, 0x7F, 0xFF)))
    index = int(rng.integers(st.SLICE_K, 512))
    if kind == "residual value":
        value = int(draw(rng, st.E4M3_NAN))
        index = int(rng.integers(0, st.SLICE_K))
    image.weights.residuals[tile.row0 + row, tile.slice, entry] = (index, value)
    tb.factory.encode(image)
    return f"residual ({index}, {value:#04x}) in row {tile.row0 + row} slice {tile.slice} entry {entry}"


def add_faults(tb, faults):
    for kind, address, decerr in faults:
        tb.add_fault(kind, address, decerr)


def remove_faults(tb, faults):
    for kind, address, _ in faults:
        getattr(tb.faults, kind).discard(address)
        (tb.wport.decerr if kind == "w_read" else tb.injector.decerr).discard(address)


# PORTS

def apply_knobs(tb, knobs):
    port = tb.wport
    port.latency = knobs.w_latency
    port.stall = knobs.w_stall
    port.stall_per_id = knobs.stall_per_id
    port.spread = knobs.spread
    port.shuffle = knobs.shuffle
    port.ar_gap = knobs.ar_gap
    tb.apply_backpressure(knobs.backpressure)
    if tb.b_delay is not None:
        tb.b_delay.latency = knobs.b_latency


def budget_of(tb, images, knobs):
    """The testbench's cycle budget, stretched for the stalls and gaps of the port settings."""
    pace = (1 - knobs.w_stall) * (1 - knobs.backpressure) * (1 - knobs.ar_gap)
    blocks = sum(st.ceil_div(max(1, min(image.desc.n, jb.MAX_N)), st.TILE_ROWS) for image in images)
    return int(2 * tb.cycle_budget(images) / pace) + 2 * knobs.b_latency * blocks + knobs.gap + knobs.w_latency


# SUBMISSION

async def submit(tb, images, knobs, budget):
    """Queue the jobs with one doorbell, or two knobs.gap cycles apart, and check them as run_jobs does."""
    if not knobs.split:
        return await tb.run_jobs(images, budget=budget)
    for image in images:
        tb.place(image)
    head = tb.write_descriptors(images[:knobs.split])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    await ClockCycles(tb.dut.clk, knobs.gap)
    head = tb.write_descriptors(images[knobs.split:])
    await tb.write_reg(jb.REG_RING_HEAD, head)
    outcomes = tb.model.run(tb.model_mem, tb.faults)
    await tb.wait_irq(budget)
    await tb.settle(budget)
    tb.locate_write_errors(outcomes)
    await tb.check(outcomes, images)
    return outcomes


def describe(plan, image, index):
    d = image.desc
    tokens = "previous outputs" if plan.chained else ",".join(plan.tokens)
    return (f"job {index}: {pk.PACKING_NAMES[d.packing]} {st.SCALE_NAMES[d.scale]} N {d.n} K {d.k} "
            f"batch {d.batch} flags {d.flags:#x} W_LEN {d.w_len:#x} scales 2^{plan.scale_range[0]} to "
            f"2^{plan.scale_range[1]} tokens {tokens}")


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs from the run's seed: shapes at the ends of their ranges, every packing, scale mode and batch, FENCE,
    build R metadata, port stalls and one error in a small share of jobs, through a ring filled more than once."""
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", cocotb.RANDOM_SEED))
    plan_rng = np.random.default_rng([seed, 1])
    slots = int(draw(plan_rng, [size for size in (3, 4, 5, 8, 12) if size <= max(3, JOBS // 2)]))
    with_b_delay = bool(plan_rng.random() < 0.5)
    tb = Testbench(dut, seed, b_latency=1 if with_b_delay else 0)
    build_r = tb.config.build_r
    tb.factory = bd.JobFactory(plan_rng, config=tb.config)
    await tb.reset()
    base = RING_BASE + 64 * int(plan_rng.integers(0, 64))
    await tb.setup_ring(base, slots)

    plans = plan_jobs(plan_rng, JOBS, build_r)
    tb.log.info("seed %d: %d jobs, ring of %d slots at %#x, write responses %s", seed, JOBS, slots, base,
                  "delayed" if with_b_delay else "direct")

    position = 0
    previous = None
    codes = []
    splits = 0
    while position < len(plans):
        room = slots - 1
        count = room if plan_rng.random() < 0.4 else int(plan_rng.integers(1, room + 1))
        chunk = plans[position:position + count]
        # a chained job needs the job before it in the same queue, and the last job raises the interrupt
        chunk[0].chained = False
        chunk[-1].flags |= jb.FLAG_IRQ
        knobs = draw_knobs(plan_rng, len(chunk), with_b_delay)
        images = []
        for offset, plan in enumerate(chunk):
            images.append(make_image(tb, plan, previous))
            previous = images[-1]
            tb.log.info("%s", describe(plan, images[-1], position + offset))
        budget = budget_of(tb, images, knobs)

        # the errors are planted once the budget is taken from the clean jobs
        planted = {}
        for offset, (plan, image) in enumerate(zip(chunk, images)):
            if plan.error is None:
                continue
            index = (tb.model.head + offset) % tb.model.slots
            text, faults, code = plant_error(tb, plan_rng, image, plan.error, tb.model.slot_address(index))
            add_faults(tb, faults)
            planted[index] = (code, faults)
            tb.log.info("job %d in slot %d: %s, code %#04x expected", position + offset, index, text, code)
        apply_knobs(tb, knobs)
        splits += bool(knobs.split)
        tb.log.info("jobs %d to %d: %s", position, position + len(chunk) - 1, knobs)

        outcomes = await submit(tb, images, knobs, budget)
        while True:
            for outcome in outcomes:
                want, faults = planted.get(outcome.index, (jb.ERR_NONE, []))
                assert outcome.code == want, \
                    f"model gives code {outcome.code:#04x} to ring slot {outcome.index}, the plan {want:#04x}"
                codes.append(outcome.code)
                if outcome.code != jb.ERR_NONE:
                    tb.log.info("ring slot %d: code %#04x at %#x", outcome.index, outcome.code, outcome.location)
                    remove_faults(tb, faults)
            if not tb.model.halted:
                break
            if tb.model.done == tb.model.head:
                # the failing job was the last of the queue, so RESUME runs nothing
                await tb.clear_irq()
                await tb.write_reg(jb.REG_CTRL, 0x3)
                await tb.check_registers()
                break
            outcomes = await resume_and_check(tb, images, budget)
        tb.clear_faults()
        await tb.clear_irq()
        position += len(chunk)

    assert len(codes) == len(plans), f"{len(codes)} outcomes for {len(plans)} jobs"
    wraps = len(plans) // slots
    errors = sorted(f"{code:#04x}" for code in codes if code)
    tb.log.info("seed %d: %d jobs through %d slots (%d wraps), %d FENCE of which %d on the previous outputs, "
                "%d queues with two doorbells, errors %s", seed, len(plans), slots, wraps,
                sum(1 for p in plans if p.flags & jb.FLAG_FENCE), sum(1 for p in plans if p.chained), splits,
                errors)
    assert wraps >= 1, f"{len(plans)} jobs do not fill a ring of {slots} slots"
