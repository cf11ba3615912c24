import random

import cocotb

from kpenv import KpEnv, packets, random_pause, regs, watchdog

QPN = 0x000501
CTAG = (packets.TPID_CTAG, 0, 100)
STAG = (packets.TPID_STAG, 0, 200)


@cocotb.test()
async def padded_minimum_frames(dut):
    """Padded minimum-size frames with zero to two tags, including retained padding after a tag insert."""
    env = KpEnv(dut, seed=51)
    rng = random.Random(51)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.host.set_pause_generator(random_pause(rng, 0.3))
        frames = []
        # minimum RoCEv2: 58 bytes untagged, padded to 60
        frames.append(packets.roce(QPN, psn=1, pad_to=60))
        # one tag, 62 bytes of headers padded to 64, the padding kept from the untagged frame
        frames.append(packets.roce(QPN, psn=2, tags=(CTAG,), pad_to=64))
        frames.append(packets.roce(QPN, psn=3, tags=(STAG, CTAG), pad_to=68))
        frames.append(packets.roce(QPN, psn=4, tags=(CTAG,), pad_to=60))
        # a 64-byte frame with one tag whose IP length gives 58 bytes
        frames.append(packets.udp_ip(bytes(12), tags=(CTAG,), pad_to=60))
        frames.append(packets.udp_ip(bytes(12), tags=(STAG, CTAG), pad_to=64))
        frames.append(packets.udp_ip(bytes(12), tags=(STAG, CTAG), pad_to=60))
        frames.append(packets.udp_ip(bytes(1), pad_to=60))
        frames.append(packets.udp_ip(bytes(18), pad_to=60))
        frames.append(packets.tcp_ip(b"", pad_to=60))
        frames.append(packets.udp_ip(bytes(1), ipv=6, pad_to=60))
        frames.append(packets.roce(QPN, psn=5, ipv=6, pad_to=60))
        frames.append(packets.raw_l2(60))
        frames.append(packets.raw_l2(60, tags=(CTAG,)))
        # padding beyond the allowance fails the length check
        frames.append(packets.udp_ip(bytes(1), pad_to=64))
        frames.append(packets.roce(QPN, psn=6, pad_to=64))
        frames.append(packets.udp_ip(bytes(12), tags=(CTAG,), pad_to=68))
        # each kind alone first, with the charges back to zero after it
        for index, frame in enumerate(frames):
            await env.send(frame)
            await env.drain()
            charged = await env.read(regs.CHARGED)
            used = await env.read(regs.BUF_USED)
            if charged or used:
                env.error(f"frame kind {index} ({len(frame)} bytes, {frame[12:14].hex()}): CHARGED {charged}, "
                          f"BUF_USED {used} after it left")
                break

        for repeat in range(4):
            order = list(frames)
            rng.shuffle(order)
            for frame in order:
                await env.send(frame)
            env.mac.set_pause_generator(random_pause(rng, 0.5) if repeat % 2 else None)
        await env.finish(qpns=[QPN])

    await watchdog(body(), 300000)
