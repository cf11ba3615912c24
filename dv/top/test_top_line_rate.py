import cocotb

from kpenv import CLK_NS, KpEnv, packets, regs, watchdog

QPN = 0x000A01
FRAMES = 10000


@cocotb.test()
async def back_to_back_65_byte_frames(dut):
    """10,000 back-to-back 65-byte frames, a MAC beat every cycle, with the host draining at line rate."""
    env = KpEnv(dut, seed=101)

    async def body():
        await env.bring_up(qpns=[QPN])
        template = packets.roce_sized(QPN, 61)
        if len(packets.with_fcs(template)) != 65:
            env.error("template is not 65 bytes")
        for psn in range(FRAMES):
            await env.send(packets.with_psn(template, 14, psn))
        start = env.cycle
        await env.wait_mac()
        mac_cycles = env.cycle - start
        await env.drain()
        delivered = env.received
        rate, gbps = env.host_rate()
        admitted = await env.read64(regs.port_stat(0, "ADMIT"))
        rx = await env.read64(regs.port_stat(0, "RX_FRAMES"))
        env.log.info("line rate: %d frames offered in %d cycles, RX_FRAMES %d, ADMIT %d, delivered %d, "
                     "dropped %d, host %.4f packets per cycle, %.2f Gb/s of frame bytes at %d ns per cycle",
                     FRAMES, mac_cycles, rx, admitted, delivered, FRAMES - delivered, rate, gbps, CLK_NS)
        await env.finish(qpns=[QPN])

    await watchdog(body(), 400000)
