import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import packets
from kprate import QPNS, RateEnv, watchdog

SEED = 721
FRAMES = 6000
BOUND = 64


class HeldCredits:
    """Keeps cr_tvalid high, returning the echoed credits and an empty return when none is owed."""

    def __init__(self, env, qpn):
        self.env = env
        self.qpn = qpn
        self.running = True
        self.accepted = 0
        self.edges = 0
        self.worst = 0
        self.late = []

    def _next(self):
        env = self.env
        if env.credit_queue:
            return env.credit_queue.popleft()
        return self.qpn, env.model.qps[self.qpn & 0xFFF].gen, 0

    async def run(self):
        env = self.env
        dut = env.dut
        current = self._next()
        dut.cr_tdata.value = (current[2] << 32) | (current[1] << 24) | current[0]
        dut.cr_tvalid.value = 1
        last = 0
        while self.running:
            await RisingEdge(dut.clk)
            self.edges += 1
            if int(dut.cr_tready.value):
                env.model.credit_return(*current)
                env.credits_returned += 1
                self.accepted += 1
                self.worst = max(self.worst, self.edges - last)
                last = self.edges
                current = self._next()
                bits = env.rng.randint(0, 15) << 28
                dut.cr_tdata.value = (current[2] << 32) | bits | (current[1] << 24) | current[0]
            elif self.edges - last == BOUND + 1:
                self.late.append(env.cycle)
        dut.cr_tvalid.value = 0
        if self.edges - last > self.worst:
            self.worst = self.edges - last


@cocotb.test()
async def credit_return_under_header_storm(dut):
    """cr_tvalid held high while 64-byte RoCEv2 frames give a header event every cycle."""
    env = RateEnv(dut, SEED, 1, 512, None)
    qpn = QPNS[0]

    async def body():
        await env.bring_up_rate()
        env.credit_hold = True
        held = HeldCredits(env, qpn)
        task = cocotb.start_soon(held.run())
        await ClockCycles(dut.clk, 200)

        frames = [packets.with_fcs(packets.with_psn(packets.roce_sized(qpn, 60), 14, psn)) for psn in range(FRAMES)]
        env.load_wire(0, frames)
        start = env.cycle
        while env.feeds[0].pending() or env.driver.busy():
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 300)
        held.running = False
        await task
        env.credit_hold = False

        beats = [record.start_cycle for record in env.feeds[0].records]
        gaps = sum(1 for earlier, later in zip(beats, beats[1:]) if later - earlier != 1)
        figures = await env.finish_rate(strict=False)
        env.report("KP1 header event every cycle with cr_tvalid held", figures)
        env.log.info("credit returns: %d accepted in %d cycles with cr_tvalid high, longest wait %d cycles; "
                     "frames sent from cycle %d with %d gaps between frame starts", held.accepted, held.edges,
                     held.worst, start, gaps)
        if gaps:
            env.error(f"{gaps} gaps between frame starts, so header events were not every cycle")
        if held.late:
            env.error(f"no credit return accepted in {BOUND} cycles, first at cycle {held.late[0]}, "
                      f"{len(held.late)} times; longest wait {held.worst} cycles")
        overrun = figures["counters"]["DROP_OVERRUN"]
        if overrun != len(env.lost):
            env.error(f"DROP_OVERRUN {overrun}, {len(env.lost)} frames lost")
        env.check()

    await watchdog(body(), 100000)
