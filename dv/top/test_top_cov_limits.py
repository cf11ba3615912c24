import cocotb

from kpcov import CovEnv
from kpenv import packets, regs, watchdog

QPN = 0x000F51
LARGEST = 16320


@cocotb.test()
async def max_frame_at_its_bounds(dut):
    """MAX_FRAME written past either bound is stored at 16,320 or 64; frames at and one byte past each bound."""
    env = CovEnv(dut, seed=871)
    env.spread()
    max_frames = [regs.port_reg(port, regs.P_MAX_FRAME) for port in env.case_ports]

    async def body():
        await env.bring_up(qpns=(QPN,))
        for max_frame in max_frames:
            await env.write(max_frame, 0x3FFF)
            stored = await env.read(max_frame)
            if stored != LARGEST or env.model.regs[max_frame] != LARGEST:
                env.error(f"MAX_FRAME at 0x{max_frame:04x} reads {stored} after a write of 16,383, {LARGEST} "
                          "expected")

        # 255 cells, the largest charge, and the widest length field, each frame on the next port
        body_len = LARGEST - 4
        tags = ((packets.TPID_CTAG, 0, 5),)
        frames = [
            packets.roce_sized(QPN, body_len, psn=1),
            packets.roce_sized(QPN, body_len, psn=2, tags=tags),
            packets.roce_sized(QPN, body_len, psn=3, ipv=6),
            packets.udp_sized(body_len, seed=4),
            packets.raw_l2(body_len, seed=5),
            packets.roce_sized(QPN, body_len + 1, psn=6),
            packets.raw_l2(body_len + 80, seed=7),
            packets.roce_sized(QPN, body_len, psn=8, bad_icrc=True),
        ]
        records = [await env.send(frame, port=turn % env.num_ports) for turn, frame in enumerate(frames)]
        await env.wait_pending(0)
        forwarded = [record.outcome.forwarded for record in records]
        if forwarded != [True] * 5 + [False] * 3:
            env.error(f"the model forwards {forwarded}")
        cells = [record.outcome.meta.cells for record in records[:5]]
        if cells != [255] * 5:
            env.error(f"the model charges {cells} cells")

        for max_frame in max_frames:
            await env.write(max_frame, 10)
            stored = await env.read(max_frame)
            if stored != 64:
                env.error(f"MAX_FRAME at 0x{max_frame:04x} reads {stored} after a write of 10, 64 expected")
        for psn in range(4):
            port = psn % env.num_ports
            await env.send(packets.roce_sized(QPN, 60, psn=10 + psn), port=port)
            await env.send(packets.raw_l2(60, seed=psn), port=port)
            await env.send(packets.raw_l2(61, seed=psn), port=port)
            await env.send(packets.roce_sized(QPN, 61, psn=20 + psn), port=port)
            await env.send_wire(packets.raw_l2(60)[:59] + bytes(4), port=port)
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 400000)
