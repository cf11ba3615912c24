import random

import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv, check_interrupt
from kpenv import packets, regs, watchdog
from test_top_interrupts import QPNS, filled_output_stage


@cocotb.test()
async def kp4_no_free_cell(dut):
    """Frames on every port whose IP length claims two cells but which write a jumbo frame's cells into a full
    buffer. One port cannot do it alone, because the cap's margin of 256 cells covers the 255 cells that a
    single frame of the largest MAX_FRAME can write beyond its charge."""
    env = PortsEnv(dut, seed=573)
    rng = random.Random(573)
    ports = env.num_ports

    def lying(qpn, psn):
        frame = bytearray(packets.roce_sized(qpn, 9000, psn=psn))
        frame[16:18] = (100).to_bytes(2, "big")
        frame[24:26] = b"\x00\x00"
        total = sum((frame[14 + i] << 8) | frame[15 + i] for i in range(0, 20, 2))
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        frame[24:26] = (~total & 0xFFFF).to_bytes(2, "big")
        return bytes(frame)

    async def body():
        await filled_output_stage(env, shared_pool=16000, alpha=7, floor=0)
        env.keep_delivered = True
        fill = 115
        for index in range(fill):
            port = index % ports
            env.queue_frame(packets.roce_sized(QPNS[port], 9000, psn=index), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 300)
        used = await env.read(regs.BUF_USED)
        charged = await env.read(regs.CHARGED)
        env.log.info("full: BUF_USED %d, CHARGED %d, model charge %d", used, charged, env.model.charged_total)

        records = []
        for index in range(4):
            port = index % ports
            records.append(env.queue_frame(lying(QPNS[port], 500 + index), port, label="lying"))
        await env.wait_idle()
        await ClockCycles(dut.clk, 300)
        lost = await env.read64(regs.global_stat("DROP_NO_FREE_CELL"))
        excess = 4 * 141 - (16384 - used)
        env.log.info("DROP_NO_FREE_CELL %d, at most %d cells beyond the free ones", lost, excess)
        if not 0 < lost <= 4 * 141:
            env.error(f"DROP_NO_FREE_CELL {lost} with {excess} cells written beyond the free ones")
        env.model.global_stats["DROP_NO_FREE_CELL"] = lost
        env.model.int_status |= 1 << regs.INT_NO_FREE_CELL
        await check_interrupt(env, regs.INT_NO_FREE_CELL, "NO_FREE_CELL")
        env.model.int_status = 0

        # a frame that lost cells may or may not also be counted as a length failure
        for port in range(ports):
            seen = await env.read64(regs.port_stat(port, "DROP_LENGTH"))
            model = env.model.port_stats[port]["DROP_LENGTH"]
            lying_here = sum(1 for record in records if record.port == port)
            if not model - lying_here <= seen <= model:
                env.error(f"port {port}: DROP_LENGTH {seen}, model {model} with {lying_here} frames that lost cells")
            env.model.port_stats[port]["DROP_LENGTH"] = seen

        env.host.pause = False
        env.credit_hold = False
        await env.drain()
        for index in range(8):
            port = index % ports
            env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 3000), psn=900 + index), port)
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)

    await watchdog(body(), 2000000)
