import cocotb
from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrHopByHop
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from kpcov import CovEnv
from kpenv import packets, regs, watchdog

QPN = 0x000F81
DEFAULT_PRIO = 5


def ether(ethertype=0x0800):
    return Ether(src=packets.SRC_MAC, dst=packets.DST_MAC, type=ethertype)


def short_ihl(ihl):
    """IPv4 whose IHL is below 5, carrying what would be a RoCEv2 packet."""
    frame = bytearray(packets.roce_sized(QPN, 200, psn=1))
    frame[14] = 0x40 | ihl
    return bytes(frame)


def fragment(offset, more):
    l3 = IP(src="10.0.0.1", dst="10.0.0.2", flags="MF" if more else 0, frag=offset) / \
        UDP(sport=0xC000, dport=packets.ROCE_PORT) / Raw(packets.bth(4, QPN, 2) + bytes(40))
    return bytes(ether() / l3)


def hop_by_hop():
    l3 = IPv6(src="fd00::1", dst="fd00::2", tc=0x2A) / IPv6ExtHdrHopByHop() / \
        UDP(sport=0xC000, dport=packets.ROCE_PORT) / Raw(packets.bth(4, QPN, 3) + bytes(40))
    return bytes(ether(0x86DD) / l3)


def other_transport(kind):
    if kind == "tcp":
        body = TCP(sport=1000, dport=packets.ROCE_PORT)
    else:
        body = UDP(sport=packets.ROCE_PORT, dport=1000)
    return bytes(ether() / IP(src="10.0.0.1", dst="10.0.0.2", tos=0x01) / body / Raw(bytes(60)))


def widest_header(ipv):
    """Two tags, then IPv4 with 40 bytes of options or IPv6, so the BTH ends close to the parser's 128 bytes."""
    tags = ((packets.TPID_STAG, 3, 100), (packets.TPID_CTAG, 6, 200))
    return packets.roce_sized(QPN, 300, psn=4, ipv=ipv, tags=tags, options_words=10 if ipv == 4 else 0, ecn=2)


@cocotb.test()
async def classification_edges(dut):
    """IHL below 5, fragments, an IPv6 extension header, port 4791 on TCP or as source, and the widest headers."""
    env = CovEnv(dut, seed=911)
    env.spread()

    async def body():
        await env.bring_up(qpns=(QPN,), port_regs={regs.P_CFG: DEFAULT_PRIO << 1, regs.P_MAX_FRAME: 2048})
        env.keep_delivered = True
        frames = [short_ihl(4), short_ihl(0), fragment(0, True), fragment(8, False), fragment(1, True),
                  hop_by_hop(), other_transport("tcp"), other_transport("source"), widest_header(4),
                  widest_header(6)]
        # each frame on the next port
        records = []
        for turn, frame in enumerate(frames):
            records.append(await env.send(frame, port=turn % env.num_ports))
        await env.wait_mac()
        kinds = [(record.outcome.forwarded, record.outcome.meta.roce if record.outcome.meta else None,
                  record.outcome.meta.cells if record.outcome.meta else None) for record in records]
        env.log.info("model (forwarded, RoCEv2, cells): %s", kinds)
        if [kind[1] for kind in kinds] != [False] * 8 + [True, True]:
            env.error("the model takes a frame other than the widest headers as RoCEv2")
        if kinds[0][2] != 32 or kinds[1][2] != 32:
            env.error("the model does not charge MAX_FRAME for IPv4 with a short IHL")

        # with DSCP trusted the widest headers take their priority from the IP header
        await env.write_ports(regs.P_CFG, (DEFAULT_PRIO << 1) | 1)
        await env.send(widest_header(4), port=2 % env.num_ports)
        await env.send(widest_header(6), port=3 % env.num_ports)
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)
