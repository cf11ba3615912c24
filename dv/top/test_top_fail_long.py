import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import regs, watchdog
from test_top_fail_burst import QPN, FailEnv, roce_frame

SEED = 1213
GROUP_FRAMES = 150
GOOD_SHARE = 0.1
GROUPS = {1: 300, 4: 100}
# banks 0 and 1 awake, the rest asleep, with CTRL.SLEEP_EN at its reset value
AWAKE_AT_START = 0x03


def group_plan(rng):
    """(frame length without FCS, FCS error) of one group: a long failing frame, then one-cell frames."""
    cells = rng.randint(60, 140)
    plan = [(64 * cells - 4, True)]
    plan += [(60, rng.random() >= GOOD_SHARE) for _ in range(GROUP_FRAMES - 1)]
    return plan


def queue_plan(env, port, plan):
    for length, fcs_error in plan:
        psn = (port << 20) | len(env.frames[port])
        frame = roce_frame(QPN, length, psn)
        env.queue_frame(port, frame, kind="fcs" if fcs_error else "pass", fcs_error=fcs_error)


async def check_banks(env):
    awake = ((await env.read(regs.STATUS)) >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
    if awake != AWAKE_AT_START:
        env.error(f"STATUS.BANK_AWAKE 0x{awake:02x} before the traffic, 0x{AWAKE_AT_START:02x} expected")


@cocotb.test()
async def long_then_short_failing(dut):
    """Groups of a long frame with an FCS error and 149 one-cell frames, nine in ten failing, on every port at a
    beat every cycle."""
    env = FailEnv(dut, SEED)
    groups = GROUPS[env.num_ports]
    plans = []
    for port in range(env.num_ports):
        rng = random.Random(SEED * 16 + port)
        plans.append([frame for _ in range(groups) for frame in group_plan(rng)])
    beats = max(sum(-(-(length + 4) // env.driver.beat_bytes) for length, _ in plan) for plan in plans)

    async def body():
        await env.bring_up_fail()
        await check_banks(env)
        for port, plan in enumerate(plans):
            queue_plan(env, port, plan)
        env.log.info("%d groups of %d frames on each of %d ports, %d beats on the longest port", groups,
                     GROUP_FRAMES, env.num_ports, beats)

        first = env.frames[0][0]
        while first.start_cycle is None:
            await ClockCycles(dut.clk, 1)
        env.log.info("first beat at cycle %d", first.start_cycle)
        await env.finish_fail()

    await watchdog(body(), beats + 100000)
