import cocotb
from cocotb.triggers import ClockCycles

from kpenv import packets
from kprate import QPNS, HeldCredits, RateEnv, watchdog

SEED = 721
FRAMES = 6000
BOUND = 64


@cocotb.test()
async def credit_return_under_header_storm(dut):
    """cr_tvalid held high while 64-byte RoCEv2 frames give a header event every cycle."""
    env = RateEnv(dut, SEED, 1, 512, None)
    qpn = QPNS[0]

    async def body():
        await env.bring_up_rate()
        env.credit_hold = True
        held = HeldCredits(env, qpn, BOUND)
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
