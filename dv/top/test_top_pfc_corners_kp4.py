import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import regs, watchdog
from kppartner import Traffic, finish_lossless
from pfccases import crossing_at_refresh, fill_below, storm_watchdog, wait_until
from test_top_pfc_partner_kp4 import FLOOR, LOSSLESS, MAX_FRAME, RESPONSE_SHORTEST, XOFF, make_env, setup


@cocotb.test()
async def crossing_at_refresh_expiry(dut):
    """The refresh corner on port 2, with the other ports idle."""
    await crossing_at_refresh(dut, make_env, setup, max_frame=MAX_FRAME, floor=FLOOR, xoff=XOFF, refresh=3000,
                              port=2)


@cocotb.test()
async def one_port_paused(dut):
    """Port 0 held in XOFF while ports 1 to 3 idle, then while they run at line rate: refresh never stops."""
    refresh = 2000
    env, headroom = make_env(dut, 703, RESPONSE_SHORTEST, refresh=refresh)
    traffic = Traffic(random.Random(703), MAX_FRAME)

    async def body():
        # lossless priorities are not served, so port 0 stays in XOFF until the end
        await setup(env, headroom, refresh=refresh, quanta={prio: 0 for prio in LOSSLESS})
        for prio in LOSSLESS:
            await fill_below(env, traffic, 0, prio, FLOOR, XOFF, extra=3)
        await wait_until(env, lambda: all(env.model.known_xoff(0, prio) for prio in LOSSLESS), 40000)
        for prio in LOSSLESS:
            if not env.model.known_xoff(0, prio):
                env.error(f"port 0 priority {prio} not in XOFF")
        env.check()

        # the other ports idle
        frames = len(env.pfc_log[0])
        await ClockCycles(dut.clk, 6 * refresh)
        idle_refreshes = len(env.pfc_log[0]) - frames
        env.log.info("%d PFC frames on port 0 in %d cycles with the other ports idle", idle_refreshes, 6 * refresh)
        if idle_refreshes < 5:
            env.error(f"{idle_refreshes} refresh frames in six refresh periods with the other ports idle")

        # the other ports at line rate, lossy and lossless on served priorities
        frames = len(env.pfc_log[0])
        start = env.cycle
        for port in (1, 2, 3):
            for index in range(120):
                if index % 2:
                    env.partners[port].add(0, traffic.lossy(traffic.rng.randint(64, 1500)))
                else:
                    env.partners[port].add(5, traffic.roce(traffic.lossless_qp(4), 5,
                                                           length=traffic.rng.randint(64, 2000)))
        await wait_until(env, lambda: not any(env.partners[port].pending() for port in (1, 2, 3)), 200000)
        busy = env.cycle - start
        busy_refreshes = len(env.pfc_log[0]) - frames
        env.log.info("%d PFC frames on port 0 in %d cycles with the other ports at line rate", busy_refreshes, busy)
        if busy_refreshes < busy // (refresh + 100):
            env.error(f"{busy_refreshes} refresh frames in {busy} cycles with the other ports busy")
        for prio in LOSSLESS:
            if not env.model.known_xoff(0, prio):
                env.error(f"port 0 priority {prio} left XOFF while it was not served")

        for prio in LOSSLESS:
            await env.write(regs.DRR_QUANTUM + 4 * prio, 2048)
        await env.drain_driven(quiet_cycles=20000)
        await finish_lossless(env, ports=(0,))

    await watchdog(body(), 200000)


@cocotb.test()
async def storm_watchdog_drop_mode(dut):
    """Port 1 priority 3 held in XOFF with nothing read from it: drop mode, its interrupt and drops, the exit."""
    await storm_watchdog(dut, make_env, setup, MAX_FRAME, FLOOR, XOFF, port=1)
