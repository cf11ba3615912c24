import random

import cocotb

from kpenv import KpEnv, packets, random_pause, regs, watchdog

QPNS = [0x000101, 0x123102, 0xFFF103]
DEFAULT_PRIO = 5
TPIDS = (packets.TPID_CTAG, packets.TPID_STAG)


def tag_sets(rng):
    yield ()
    for tpid in TPIDS:
        yield ((tpid, rng.randint(0, 7), rng.randint(1, 4094)),)
    for outer in TPIDS:
        yield ((outer, rng.randint(0, 7), rng.randint(1, 4094)), (packets.TPID_CTAG, rng.randint(0, 7), 7))


@cocotb.test()
async def roce_ipv4_options_ipv6_tags(dut):
    """RoCEv2 over IPv4 with options and over IPv6 with zero to two tags; other traffic to the default queue."""
    env = KpEnv(dut, seed=21)
    rng = random.Random(21)

    async def body():
        await env.bring_up(qpns=QPNS, port_regs={regs.P_CFG: DEFAULT_PRIO << 1})
        env.mac.set_pause_generator(random_pause(rng, 0.3))
        env.host.set_pause_generator(random_pause(rng, 0.2))
        psn = 0
        for _round in range(3):
            for tags in tag_sets(rng):
                for ipv in (4, 6):
                    words = range(0, 11) if ipv == 4 else [0]
                    for options in words:
                        qpn = rng.choice(QPNS)
                        length = rng.randint(0, 600)
                        frame = packets.roce(qpn, psn=psn, opcode=rng.choice([4, 10, 0x64]),
                                             payload=bytes(rng.getrandbits(8) for _ in range(length)), ipv=ipv,
                                             tags=tags, options_words=options, dscp=rng.randint(0, 63))
                        await env.send(frame)
                        psn += 1
                    # other traffic of the same shape
                    await env.send(packets.udp_ip(bytes(40), ipv=ipv, tags=tags, dport=4790))
                    await env.send(packets.tcp_ip(bytes(100), ipv=ipv, tags=tags))
                await env.send(packets.raw_l2(200, tags=tags))
            # a fragment and a three-tag frame are not RoCEv2
            frag = bytearray(packets.roce(QPNS[0], psn=psn))
            frag[14 + 6] |= 0x20
            frag[14 + 10:14 + 12] = b"\x00\x00"
            header = bytes(frag[14:34])
            total = sum((header[i] << 8) | header[i + 1] for i in range(0, 20, 2))
            while total >> 16:
                total = (total & 0xFFFF) + (total >> 16)
            checksum = ~total & 0xFFFF
            frag[24:26] = checksum.to_bytes(2, "big")
            await env.send(bytes(frag))
            three = ((packets.TPID_CTAG, 1, 1), (packets.TPID_CTAG, 2, 2), (packets.TPID_CTAG, 3, 3))
            await env.send(packets.roce(QPNS[1], psn=psn, tags=three))
            await env.wait_mac()

        # priority from DSCP
        await env.drain()
        await env.write(regs.port_reg(0, regs.P_CFG), (DEFAULT_PRIO << 1) | 1)
        for dscp in range(64):
            await env.send(packets.roce(QPNS[2], psn=dscp, dscp=dscp, ipv=4 if dscp % 2 else 6,
                                        tags=((packets.TPID_CTAG, 7 - dscp % 8, 3),), payload=bytes(dscp)))
        await env.finish(qpns=QPNS)

    await watchdog(body(), 600000)
