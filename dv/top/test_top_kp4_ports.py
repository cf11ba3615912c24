import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from kp4env import PortsEnv, random_frame
from kpenv import packets, random_pause, regs, watchdog

QPN = 0x000601
QPNS = (QPN, 0x000602, 0x010603, 0x000604)
PORTS = 4
# the reset leaves the Q-Channel stopped, and with qreqn high the exit opens the ports in this cycle
READY_CYCLE = 5


async def sample_readies(env, cycles, trace):
    """Values of the middle of cycles 0 to cycles - 1, called in cycle 0, the cycle in which rst_n rises."""
    dut = env.dut
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        trace.append((int(dut.s_axil_arready.value), int(dut.s_axil_awready.value), int(dut.s_axil_wready.value),
                      int(dut.cr_tready.value), int(dut.mac_rx_tready.value), int(dut.mac_rx_tvalid.value),
                      int(dut.pfc_tvalid.value), int(dut.host_tvalid.value), int(dut.cnp_tvalid.value)))


@cocotb.test()
async def kp4_reset_in_mid_traffic(dut):
    """Reset with a jumbo frame in progress on every port, then every port used in the first cycle after it."""
    env = PortsEnv(dut, seed=541)
    rng = random.Random(541)
    env.driver.hold_in_reset = True

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.set_pause_generator(random_pause(rng, 0.5))
        for index in range(6):
            for port in range(PORTS):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 3000), psn=index), port)
        await env.wait_idle()
        held = [env.queue_frame(packets.roce_sized(QPNS[port], 9000, psn=99), port, label="held")
                for port in range(PORTS)]
        while not all(record.beat_cycles and len(record.beat_cycles) > 20 for record in held):
            await RisingEdge(dut.clk)

        # reset while every port is in the middle of its long frame
        env.in_reset = True
        env.port_up = False
        env.enabled_ports = 0
        dut.cr_tvalid.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 6)
        env.expected.clear()
        env.credit_queue.clear()
        env.cnp_seen.clear()
        env.model.reset()
        if len(env.driver.cut) != PORTS:
            env.error(f"{len(env.driver.cut)} frames held across the reset, {PORTS} expected")

        # every port is used from the first cycle after reset
        dut.rst_n.value = 1
        env.reset_cycle = env.cycle
        env.in_reset = False
        trace = []
        sampler = cocotb.start_soon(sample_readies(env, 8, trace))
        dut.cr_tdata.value = (3 << 32) | (1 << 24) | QPN
        dut.cr_tvalid.value = 1
        # a grant with no request is ignored
        env.pfc_gnt_owned = True
        dut.pfc_gnt.value = (1 << PORTS) - 1
        env.host.pause = False
        env.cnp_ready_busy = 0.0
        read = cocotb.start_soon(env.read_resp(regs.ID))
        write = cocotb.start_soon(env.write_resp(regs.INT_ENABLE, 0x2A))
        await RisingEdge(dut.clk)
        dut.pfc_gnt.value = 0
        env.pfc_gnt_owned = False
        while not int(dut.cr_tready.value):
            await RisingEdge(dut.clk)
        dut.cr_tvalid.value = 0
        env.model.credit_return(QPN, 1, 3)
        value, resp = await read
        write_resp = await write
        await sampler
        env.log.info("arready, awready, wready, cr_tready, mac_rx_tready, mac_rx_tvalid, pfc_tvalid, host_tvalid, "
                     "cnp_tvalid after reset: %s", trace)
        if value != 0x4B500000 | PORTS or resp != 0:
            env.error(f"first read after reset: 0x{value:08x} response {resp}")
        if write_resp != 0:
            env.error(f"first write after reset: response {write_resp}")
        env.model.write(regs.INT_ENABLE, 0x2A)
        for cycle, sample in enumerate(trace[:READY_CYCLE]):
            if any(sample[:4]):
                env.error(f"ready high in cycle {cycle} after reset: {sample}")
        if not all(trace[READY_CYCLE][:4]):
            env.error(f"register or credit port not ready in cycle {READY_CYCLE} after reset: {trace[READY_CYCLE]}")
        for sample in trace:
            if sample[4]:
                env.error("mac_rx_tready high during the QP memory clear")
            if sample[5] != (1 << PORTS) - 1:
                env.error(f"the MAC stopped offering its held beats: tvalid 0x{sample[5]:x}")
            if any(sample[6:]):
                env.error(f"PFC, host or CNP output valid right after reset: {sample}")
        enable = await env.read(regs.INT_ENABLE)
        if enable != 0x2A:
            env.error(f"INT_ENABLE reads 0x{enable:02x} after the first write, 0x2a written")

        # the held tails meet enabled ports and are discarded as out of sync
        await env.enable_ports(0xF)
        env.port_up = False
        await env.wait_init()
        if env.cycle - env.reset_cycle < 4096:
            env.error(f"QP_INIT_DONE after {env.cycle - env.reset_cycle} cycles, the clear takes 4,096")
        for record in env.driver.cut:
            env.model.receive(record.port, record.wire, in_progress=True)
        env.driver.cut.clear()
        env.driver.hold_in_reset = False
        await env.wait_idle()
        env.port_up = True

        # fresh traffic after the reset
        await env.write(regs.SHARED_POOL, 14000)
        for port in range(PORTS):
            for prio in range(8):
                await env.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
        await env.write(regs.COMMIT, 1)
        for qpn in QPNS:
            await env.qp_install(qpn)
        for index in range(10):
            for port in range(PORTS):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 3000), psn=index), port)
                env.queue_frame(packets.udp_sized(rng.randint(60, 3000), seed=index), port)
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 1500000)


@cocotb.test()
async def kp4_ports_disabled_and_enabled_in_traffic(dut):
    """Each port in turn is disabled inside a jumbo frame and enabled inside the next, with the others loaded."""
    env = PortsEnv(dut, seed=542)
    rng = random.Random(542)
    marks = {}

    def listener(port, record, beat):
        if record.label in ("disable", "enable") and beat == 60:
            marks[record.label] = env.cycle

    env.driver.beat_listeners.append(listener)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.set_pause_generator(random_pause(rng, 0.4))
        index = 0
        for victim in range(PORTS):
            others = [port for port in range(PORTS) if port != victim]
            for _ in range(8):
                for port in range(PORTS):
                    env.queue_frame(random_frame(rng, QPNS, index), port)
                    index += 1
            await env.wait_sent()

            # disabled after the headers of a jumbo frame, which is then ended without a count
            marks.clear()
            frame = packets.roce_sized(QPNS[victim], 9000, psn=777)
            record = env.queue_frame(frame, victim, label="disable", aborted=True)
            for _ in range(6):
                for port in others:
                    env.queue_frame(random_frame(rng, QPNS, index), port)
                    index += 1
            while "disable" not in marks:
                await RisingEdge(dut.clk)
            await env.enable_ports(0xF & ~(1 << victim))
            written = env.cycle
            while record.end_cycle is None:
                await RisingEdge(dut.clk)
            if written >= record.end_cycle:
                env.error(f"port {victim}: the disable did not land inside the frame")

            # a frame on the disabled port is discarded without a count
            env.queue_frame(packets.udp_sized(300), victim)
            # enabled inside the next jumbo frame, which is discarded as out of sync
            record = env.queue_frame(packets.roce_sized(QPNS[victim], 9000, psn=778), victim, label="enable")
            while "enable" not in marks:
                await RisingEdge(dut.clk)
            await env.enable_ports(0xF)
            written = env.cycle
            while record.end_cycle is None:
                await RisingEdge(dut.clk)
            if written >= record.end_cycle:
                env.error(f"port {victim}: the enable did not land inside the frame")
            env.model.receive(victim, record.wire, in_progress=True)
            for _ in range(4):
                for port in range(PORTS):
                    env.queue_frame(random_frame(rng, QPNS, index), port)
                    index += 1
            await env.wait_sent()
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 3000000)
