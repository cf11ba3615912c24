import random

import cocotb

from kp4env import PortsEnv
from kpenv import packets, random_pause, regs, watchdog

QPNS = (0x000101, 0x123102, 0xFFF103, 0x000204)
TPIDS = (packets.TPID_CTAG, packets.TPID_STAG)
PCP_MAPS = (0xFAC688, 0x053977, 0x688FAC, 0x1D2B4E)
DEFAULT_PRIO = (5, 0, 3, 6)


def dscp_word(port, k):
    return sum(((k * 5 + i + 3 * port) & 7) << (3 * i) for i in range(8))


def tag_sets(rng):
    yield ()
    for tpid in TPIDS:
        yield ((tpid, rng.randint(0, 7), rng.randint(1, 4094)),)
    for outer in TPIDS:
        yield ((outer, rng.randint(0, 7), rng.randint(1, 4094)), (packets.TPID_CTAG, rng.randint(0, 7), 7))


def fragment(frame):
    data = bytearray(frame)
    data[14 + 6] |= 0x20
    data[24:26] = b"\x00\x00"
    header = bytes(data[14:34])
    total = sum((header[i] << 8) | header[i + 1] for i in range(0, 20, 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    data[24:26] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def port_frames(rng, port, psn):
    """Every header shape of the KP1 header test, for one port."""
    frames = []
    for tags in tag_sets(rng):
        for ipv in (4, 6):
            for options in (range(0, 11) if ipv == 4 else [0]):
                payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 600)))
                frames.append(packets.roce(rng.choice(QPNS), psn=psn, opcode=rng.choice([4, 10, 0x64]),
                                           payload=payload, ipv=ipv, tags=tags, options_words=options,
                                           dscp=rng.randint(0, 63), ecn=0))
                psn += 1
            frames.append(packets.udp_ip(bytes(40), ipv=ipv, tags=tags, dport=4790))
            frames.append(packets.tcp_ip(bytes(100), ipv=ipv, tags=tags))
        frames.append(packets.raw_l2(200, tags=tags, seed=port))
    frames.append(fragment(packets.roce(QPNS[0], psn=psn)))
    three = ((packets.TPID_CTAG, 1, 1), (packets.TPID_CTAG, 2, 2), (packets.TPID_CTAG, 3, 3))
    frames.append(packets.roce(QPNS[1], psn=psn, tags=three))
    rng.shuffle(frames)
    return frames, psn + 1


@cocotb.test()
async def kp4_headers_all_ports(dut):
    """Tags, IPv4 options, IPv6 and the per-port PCP and DSCP tables with all four ports loaded at once."""
    env = PortsEnv(dut, seed=501)
    rng = random.Random(501)

    async def body():
        port_regs = {
            regs.P_CFG: lambda port: DEFAULT_PRIO[port] << 1,
            regs.P_PCP_MAP: lambda port: PCP_MAPS[port],
        }
        for k in range(8):
            port_regs[regs.P_DSCP_MAP + 4 * k] = lambda port, k=k: dscp_word(port, k)
        await env.bring_up(qpns=QPNS, port_regs=port_regs)
        env.host.set_pause_generator(random_pause(rng, 0.3))

        # priority from the PCP of the outer tag, then from the DSCP on ports 1 and 3
        for trust in (0, 0b1010):
            if trust:
                await env.wait_idle()
                await env.drain()
                for port in range(4):
                    await env.write(regs.port_reg(port, regs.P_CFG),
                                    (DEFAULT_PRIO[port] << 1) | ((trust >> port) & 1))
            psn = 0
            lists = []
            for port in range(4):
                frames, psn = port_frames(rng, port, psn)
                lists.append(frames)
            for index in range(max(len(frames) for frames in lists)):
                for port in range(4):
                    if index < len(lists[port]):
                        env.queue_frame(lists[port][index], port)
                if index % 16 == 15:
                    await env.wait_sent(limit=32)
            await env.wait_sent()

        # every DSCP on every port, trusted
        await env.wait_idle()
        await env.drain()
        for port in range(4):
            await env.write(regs.port_reg(port, regs.P_CFG), (DEFAULT_PRIO[port] << 1) | 1)
        for dscp in range(64):
            for port in range(4):
                env.queue_frame(packets.roce(QPNS[(dscp + port) % 4], psn=dscp, dscp=dscp,
                                             ipv=4 if (dscp + port) % 2 else 6,
                                             tags=((packets.TPID_CTAG, 7 - dscp % 8, 3),), payload=bytes(dscp)),
                                port)
        await env.wait_sent()

        # every received priority of every port was used
        seen = {(meta.port, meta.aprio) for meta, _ in env.delivered}
        missing = [(port, prio) for port in range(4) for prio in range(8) if (port, prio) not in seen]
        if missing:
            env.error(f"no packet delivered from accounting queues {missing}")
        await env.finish_ports(qpns=QPNS)

    env.keep_delivered = True
    await watchdog(body(), 3000000)
