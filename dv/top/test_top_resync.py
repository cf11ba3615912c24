import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv, random_frame
from kpenv import RESP_OKAY, packets, regs, watchdog

QPNS = (0x000A01, 0x000A02, 0x010A03)

# the MAC may hold tvalid low for at most 15 cycles inside a frame
MAX_GAP = 15
STALL_BEAT = 12
LONG_FRAME = 3000


def gaps(rng, busy=0.2):
    """tvalid low in runs of 1 to 6 cycles, well inside the bound on a gap."""
    while True:
        if rng.random() < busy:
            for _ in range(rng.randint(1, 6)):
                yield True
        yield False


async def configure(env, ports):
    """What bring_up writes after reset, for a reset that the test makes itself."""
    await env.write(regs.SHARED_POOL, 14000)
    for port in range(env.num_ports):
        for prio in range(8):
            await env.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
            await env.write(regs.queue_reg(port, prio, regs.Q_FLOOR), 32)
    await env.write(regs.COMMIT, 1)
    for qpn in QPNS:
        await env.qp_install(qpn)
    await env.enable_ports(ports)


def traffic(env, rng, count, label):
    for port in range(env.num_ports):
        for index in range(count):
            env.queue_frame(random_frame(rng, QPNS, index), port, label=None if index else f"{label} {port}")


def long_frame(index):
    return packets.roce_sized(QPNS[index % len(QPNS)], LONG_FRAME, psn=1000 + index)


async def gap_length(env, port, limit):
    """Cycles from now until the port offers a beat again, failing past limit."""
    stream = env.driver.ports[port]
    cycles = 0
    while not stream.valid and stream.frame is not None:
        await RisingEdge(env.dut.clk)
        cycles += 1
        if cycles > limit:
            env.error(f"port {port}: tvalid low for more than {limit} cycles inside a frame")
            break
    return cycles


@cocotb.test()
async def reset_in_gap(dut):
    """Reset while every port is inside a frame, port 0 with tvalid low, and accesses in the first cycle after.

    The MAC keeps its frames across the reset and offers the next beat before 16 idle cycles pass, so each
    tail is held through the QP memory clear and discarded up to its last beat. The ports are enabled during
    the clear, so every tail is counted once in DISCARD_SYNC, and none of it reaches the host.
    """
    env = PortsEnv(dut, seed=171)
    rng = random.Random(171)

    async def body():
        ports = (1 << env.num_ports) - 1
        await env.bring_up(qpns=QPNS)
        for port in range(env.num_ports):
            env.driver.set_pause(port, gaps(random.Random(171 + port)))
        traffic(env, rng, 6, "before")
        await env.wait_idle()
        await env.drain()

        # every port inside a long frame, port 0 holding tvalid low after STALL_BEAT beats
        env.driver.set_pause(0, None)
        env.driver.hold_in_reset = True
        for port in range(env.num_ports):
            env.queue_frame(long_frame(port), port, label=f"held {port}")
        env.driver.stall(0, STALL_BEAT)
        await env.driver.wait_stalled(0)
        env.in_reset = True
        env.port_up = False
        dut.cr_tvalid.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        env.driver.release(0)
        await ClockCycles(dut.clk, 3)
        env.expected.clear()
        env.credit_queue.clear()
        env.model.reset()

        # a read and the enable of every port issued in the first cycle after reset
        dut.rst_n.value = 1
        env.reset_cycle = env.cycle
        env.in_reset = False
        read = cocotb.start_soon(env.read_resp(regs.ID))
        enable = cocotb.start_soon(env.write(regs.CTRL, ports))
        value, resp = await read
        await enable
        env.enabled_ports = ports
        if value != env.model.regs[regs.ID] or resp != RESP_OKAY:
            env.error(f"read of ID issued in the first cycle after reset: 0x{value:08x}, response {resp}")
        held = list(env.driver.cut)
        env.log.info("frames held across the reset: %s", [(record.port, record.label) for record in held])
        if not any(record.port == 0 for record in held):
            env.error("port 0 was not inside its frame at the reset")
        for record in held:
            env.model.receive(record.port, record.wire, in_progress=True)

        await env.wait_init()
        await env.wait_idle()
        env.driver.hold_in_reset = False
        env.driver.cut.clear()
        env.port_up = True
        for port in range(env.num_ports):
            seen = await env.read64(regs.port_stat(port, "DISCARD_SYNC"))
            expected = env.model.port_stats[port]["DISCARD_SYNC"]
            if seen != expected:
                env.error(f"port {port}: DISCARD_SYNC {seen} after the held tails, {expected} expected")

        # fresh traffic with gaps after the reset
        await configure(env, ports)
        for port in range(env.num_ports):
            env.driver.set_pause(port, gaps(random.Random(271 + port)))
        traffic(env, rng, 8, "after")
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 600000)


@cocotb.test()
async def enable_in_gap(dut):
    """Port 0 enabled and disabled while its MAC is inside a frame with tvalid low.

    A frame that starts on the disabled port and goes on after the enable is discarded and counted in
    DISCARD_SYNC. A frame that the disable cuts after its headers is admitted and rolled back with no
    counter. The other ports carry traffic with gaps throughout and lose nothing.
    """
    env = PortsEnv(dut, seed=172)
    rng = random.Random(172)
    others = ((1 << env.num_ports) - 1) & ~1

    async def body():
        await env.bring_up(qpns=QPNS, ports=others)
        for port in range(env.num_ports):
            env.driver.set_pause(port, gaps(random.Random(172 + port)))
        for port in range(1, env.num_ports):
            for index in range(20):
                env.queue_frame(random_frame(rng, QPNS, index), port)

        # a frame starts on the disabled port, which is enabled in a gap of its own
        env.driver.set_pause(0, None)
        started = env.queue_frame(long_frame(0), 0, label="enabled inside")
        env.driver.stall(0, STALL_BEAT)
        await env.driver.wait_stalled(0)
        start = env.cycle
        await env.enable_ports(others | 1)
        env.driver.release(0)
        gap = env.cycle - start + await gap_length(env, 0, MAX_GAP)
        env.log.info("port 0 enabled inside its frame, tvalid low for %d cycles", gap)
        if gap > MAX_GAP:
            env.error(f"the enable took {gap} cycles of the gap, more than the MAC may idle inside a frame")
        env.model.receive(0, started.wire, in_progress=True)
        await env.wait_idle()
        if started.outcome.forwarded:
            env.error("the model forwards a frame that started on a disabled port")

        # a frame cut by the disable after its headers
        cut = env.queue_frame(long_frame(1), 0, label="disabled inside", aborted=True)
        env.driver.stall(0, STALL_BEAT)
        await env.driver.wait_stalled(0)
        start = env.cycle
        await env.enable_ports(others)
        env.port_up = True
        env.driver.release(0)
        gap = env.cycle - start + await gap_length(env, 0, MAX_GAP)
        env.log.info("port 0 disabled inside its frame, tvalid low for %d cycles", gap)
        if gap > MAX_GAP:
            env.error(f"the disable took {gap} cycles of the gap, more than the MAC may idle inside a frame")
        await env.wait_idle()
        if cut.outcome is None or cut.outcome.forwarded:
            env.error(f"the model does not roll back the frame cut by the disable: {cut.outcome}")

        # both ports on again with gaps, and the rest of the traffic
        await env.enable_ports(others | 1)
        env.driver.release(0)
        env.driver.set_pause(0, gaps(random.Random(372)))
        traffic(env, rng, 8, "after")
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 600000)
