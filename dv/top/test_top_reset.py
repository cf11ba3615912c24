import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from kpenv import KpEnv, packets, random_pause, regs, watchdog

QPN = 0x000601
# the reset leaves the Q-Channel stopped, and with qreqn high the exit opens the ports in this cycle
READY_CYCLE = 5


async def sample_readies(env, cycles, trace):
    """Values of the middle of cycles 0 to cycles - 1, called in cycle 0, the cycle in which rst_n rises."""
    dut = env.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        trace.append((int(dut.s_axil_arready.value), int(dut.s_axil_awready.value), int(dut.cr_tready.value),
                      int(dut.mac_rx_tready.value), int(dut.mac_rx_tvalid.value)))


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with a frame held by the MAC across it, and every port used in the first cycle after reset."""
    env = KpEnv(dut, seed=61)
    rng = random.Random(61)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.host.set_pause_generator(random_pause(rng, 0.5))
        for psn in range(12):
            await env.send(packets.roce_sized(QPN, rng.randint(60, 3000), psn=psn))
        held = packets.with_fcs(packets.roce_sized(QPN, 9000, psn=99))
        await env.send_wire(held)
        while env.mac.count() or not env.mac.active:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 20)
        if not env.mac.active:
            env.error("the long frame ended before the reset")

        # reset while the mac is in the middle of the long frame
        env.in_reset = True
        env.port_up = False
        dut.cr_tvalid.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 6)
        env.expected.clear()
        env.credit_queue.clear()
        env.model.reset()

        # every port is used from the first cycle after reset
        dut.rst_n.value = 1
        env.reset_cycle = env.cycle
        env.in_reset = False
        trace = []
        sampler = cocotb.start_soon(sample_readies(env, 8, trace))
        dut.cr_tdata.value = (3 << 32) | (1 << 24) | QPN
        dut.cr_tvalid.value = 1
        read = cocotb.start_soon(env.read_resp(regs.ID))
        while True:
            await RisingEdge(dut.clk)
            if int(dut.cr_tready.value):
                break
        dut.cr_tvalid.value = 0
        env.model.credit_return(QPN, 1, 3)
        value, resp = await read
        await sampler
        env.log.info("arready, awready, cr_tready, mac_rx_tready, mac_rx_tvalid after reset: %s", trace)
        if value != 0x4B500001 or resp != 0:
            env.error(f"first read after reset: 0x{value:08x} response {resp}")
        for cycle, (arready, awready, cr_ready, mac_ready, mac_valid) in enumerate(trace[:READY_CYCLE]):
            if arready or awready or cr_ready:
                env.error(f"ready high in cycle {cycle} after reset: {trace[cycle]}")
        if not all(trace[READY_CYCLE][:3]):
            env.error(f"register or credit port not ready in cycle {READY_CYCLE} after reset: {trace[READY_CYCLE]}")
        if any(sample[3] for sample in trace):
            env.error("mac_rx_tready high during the QP memory clear")
        if not all(sample[4] for sample in trace):
            env.error("the MAC stopped offering its held beat")

        # enable the port during the clear, so that the held tail meets an enabled port
        await env.enable()
        env.port_up = False
        init_start = env.cycle
        await env.wait_init()
        if env.cycle - env.reset_cycle < 4096:
            env.error(f"QP_INIT_DONE after {env.cycle - env.reset_cycle} cycles, the clear takes 4,096")
        del init_start
        env.model.receive(0, held, in_progress=True)
        await env.mac.wait()
        env.port_up = True

        # fresh traffic after the reset
        await env.configure()
        await env.qp_install(QPN)
        for psn in range(20):
            await env.send(packets.roce_sized(QPN, rng.randint(60, 3000), psn=psn))
            await env.send(packets.udp_sized(rng.randint(60, 3000), seed=psn))
        await env.finish(qpns=[QPN])

    await watchdog(body(), 600000)


@cocotb.test()
async def first_frame_after_reset(dut):
    """The first frame that starts after reset, with the port enabled before it, is received."""
    env = KpEnv(dut, seed=62)

    async def body():
        await env.bring_up(qpns=[QPN], idle_frame=False)
        await ClockCycles(dut.clk, 100)
        for psn in range(4):
            await env.send(packets.roce_sized(QPN, 100 + 200 * psn, psn=psn))
        await env.finish(qpns=[QPN])

    await watchdog(body(), 200000)
