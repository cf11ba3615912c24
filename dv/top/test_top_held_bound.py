import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import regs, watchdog
from kpmodel import telem
from kprate import WIRE_100G, WIRE_25G
from test_top_fail_burst import MAX_REPORTED, QPN, FailEnv, roce_frame
from test_top_fail_long import check_banks

SEED = 2741
BACKLOG_FRAMES = 240
BACKLOG_LENGTH = 380
MIX_FRAMES = 2500
LINE_RATE = {1: WIRE_100G, 4: WIRE_25G}
SAMPLE_CYCLES = 100
COUNT_FIELD = 0x7FFF
# the host output may read this many cells of a stopped host ahead, and releases them as it reads
HOST_AHEAD = 16

# share, FCS error, fewest and most cells
MIX = (
    (0.55, True, 2, 2),
    (0.20, True, 1, 1),
    (0.05, True, 20, 140),
    (0.15, False, 1, 3),
    (0.05, False, 6, 40),
)


def held_bound(env):
    """H = 2 * NUM_PORTS * ceil(MAX_FRAME / 64) of the specification, with the largest MAX_FRAME of the ports.

    Nothing is added for cells read toward the host. The interface specification releases such a cell's charge
    in the cycle of its read (Admission, Release) and returns the cell to its free list in that same cycle
    (Buffer).
    """
    max_frame = max(env.model.port_cfg(port, regs.P_MAX_FRAME) for port in range(env.num_ports))
    return 2 * env.num_ports * -(-max_frame // 64)


def mix_plan(rng, count):
    """(frame length without FCS, FCS error) of each frame, every one drawn alone from the mix."""
    plan = []
    for _ in range(count):
        draw = rng.random()
        for share, fcs_error, fewest, most in MIX:
            if draw < share:
                break
            draw -= share
        plan.append((64 * rng.randint(fewest, most) - 4, fcs_error))
    return plan


class HeldSampler:
    """BUF_USED less CHARGED over the register port every SAMPLE_CYCLES cycles, held to a bound.

    CHARGED is read first and BUF_USED second. The merge passes at most one cell a cycle to the buffer
    (Receive path), so BUF_USED can have grown by no more than the cycles from the first read's call to the
    second read's return, and the sample takes them off. The result is then never above BUF_USED - CHARGED in
    the cycle that CHARGED was sampled.
    """

    def __init__(self, env, bound):
        self.env = env
        self.bound = bound
        self.running = True
        self.samples = 0
        self.over = 0
        self.largest = None
        self.largest_raw = None
        self.longest_span = 0

    async def run(self):
        env = self.env
        due = env.cycle
        while self.running:
            if env.cycle < due:
                await ClockCycles(env.dut.clk, due - env.cycle)
            due += SAMPLE_CYCLES
            start = env.cycle
            charged = (await env.read(regs.CHARGED)) & COUNT_FIELD
            used = (await env.read(regs.BUF_USED)) & COUNT_FIELD
            span = env.cycle - start
            raw = used - charged
            held = raw - span
            self.samples += 1
            self.longest_span = max(self.longest_span, span)
            if self.largest is None or held > self.largest[0]:
                self.largest = (held, start, used, charged, span)
            self.largest_raw = raw if self.largest_raw is None else max(self.largest_raw, raw)
            if held > self.bound:
                self.over += 1
                if self.over <= MAX_REPORTED:
                    env.error(f"cycle {start}: BUF_USED {used} - CHARGED {charged} - {span} cycles of the reads "
                              f"is {held}, above the held bound {self.bound}")

    def report(self):
        if self.largest is None:
            self.env.error("no sample of BUF_USED and CHARGED was taken")
            return
        held, cycle, used, charged, span = self.largest
        self.env.log.info("held bound %d: %d samples, %d above it, largest %d at cycle %d (BUF_USED %d, CHARGED %d, "
                          "%d cycles of the reads), largest without the read time %d, longest read pair %d cycles",
                          self.bound, self.samples, self.over, held, cycle, used, charged, span, self.largest_raw,
                          self.longest_span)
        if self.over > MAX_REPORTED:
            self.env.error(f"{self.over} samples above the held bound {self.bound}, the first {MAX_REPORTED} "
                           "reported")


async def sent(env):
    while any(feed.pending() for feed in env.feeds) or env.driver.busy():
        await ClockCycles(env.dut.clk, 16)


async def check_backlog(env, cells):
    charged = (await env.read(regs.CHARGED)) & COUNT_FIELD
    used = (await env.read(regs.BUF_USED)) & COUNT_FIELD
    env.log.info("backlog of %d cells with the host stopped: CHARGED %d, BUF_USED %d", cells, charged, used)
    for name, value in (("CHARGED", charged), ("BUF_USED", used)):
        if not cells - HOST_AHEAD <= value <= cells:
            env.error(f"{name} {value} with the host stopped, {cells - HOST_AHEAD} to {cells} expected")


async def check_overrun(env):
    for port in range(env.num_ports):
        overrun = await env.read64(regs.port_stat(port, "DROP_OVERRUN"))
        if overrun:
            env.error(f"port {port}: DROP_OVERRUN {overrun} at line rate")


async def run_held(dut, paced):
    env = FailEnv(dut, SEED + paced)
    bound = held_bound(env)
    decide = telem.DECIDE_CYCLES[env.num_ports]

    async def body():
        await env.bring_up_fail()
        await check_banks(env)
        if paced:
            for port in range(env.num_ports):
                env.driver.set_rate(port, LINE_RATE[env.num_ports])
        sampler = HeldSampler(env, bound)
        sampling = cocotb.start_soon(sampler.run())

        # backlog with the host stopped
        env.host.pause = True
        for port in range(env.num_ports):
            for _ in range(BACKLOG_FRAMES):
                psn = (port << 20) | len(env.frames[port])
                env.queue_frame(port, roce_frame(QPN, BACKLOG_LENGTH, psn))
        await sent(env)
        await ClockCycles(dut.clk, decide)
        cells = BACKLOG_FRAMES * -(-(BACKLOG_LENGTH + 4) // 64) * env.num_ports
        await check_backlog(env, cells)

        # failing frames while the host drains
        env.host.pause = False
        for port in range(env.num_ports):
            for length, fcs_error in mix_plan(random.Random(SEED * 16 + port), MIX_FRAMES):
                psn = (port << 20) | len(env.frames[port])
                env.queue_frame(port, roce_frame(QPN, length, psn), kind="fcs" if fcs_error else "pass",
                                fcs_error=fcs_error)
        await sent(env)
        await ClockCycles(dut.clk, decide)
        sampler.running = False
        await sampling
        sampler.report()

        # the header queue never fills at line rate
        if paced:
            await check_overrun(env)
        await env.finish_fail()

    await watchdog(body(), 600000)


@cocotb.test()
async def line_rate(dut):
    """A backlog under a stopped host, then failing frames at the line rate while the host drains it, with the
    held cells sampled against their bound."""
    await run_held(dut, True)


@cocotb.test()
async def beat_rate(dut):
    """The same at a beat every cycle."""
    await run_held(dut, False)
