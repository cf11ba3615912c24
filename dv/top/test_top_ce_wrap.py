import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog

QPNS = (0x000C21, 0x000C22, 0x010C23, 0x000C24)
FILLER_PRIO = 7
# checksums before the rewrite: the sum wraps past 0xFFFF, or lands on it exactly
CHECKSUMS = (0x0000, 0x0001, 0x0002, 0x0003, 0xFFFE, 0xFFFD, 0x8000)


def header_sum(header):
    total = sum((header[i] << 8) | header[i + 1] for i in range(0, len(header), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ip_with_checksum(checksum, ecn, roce, qpn, psn):
    """Ethernet frame of an IPv4 packet whose header checksum is the given value, set by its identification."""
    ip = IP(src="10.0.0.1", dst="10.0.0.2", tos=(10 << 2) | ecn, ttl=64, id=0, chksum=0)
    if roce:
        body = UDP(sport=0xC000, dport=packets.ROCE_PORT) / Raw(packets.bth(4, qpn, psn) + bytes(40) + bytes(4))
    else:
        body = UDP(sport=1234, dport=5000) / Raw(bytes(60))
    raw = bytearray(bytes(ip / body))
    raw[10:12] = b"\x00\x00"
    base = header_sum(raw[:20])
    target = ~checksum & 0xFFFF
    ident = next(value for value in range(0x10000)
                 if ((base + value) & 0xFFFF) + ((base + value) >> 16) == target)
    raw[4:6] = ident.to_bytes(2, "big")
    raw[10:12] = checksum.to_bytes(2, "big")
    if header_sum(raw[:20]) != 0xFFFF:
        raise ValueError(f"no identification gives checksum 0x{checksum:04x}")
    if roce:
        raw[-4:] = packets.icrc(bytes(raw))
    return bytes(Ether(src=packets.SRC_MAC, dst=packets.DST_MAC, type=0x0800)) + bytes(raw)


@cocotb.test()
async def ce_rewrite_checksum_wrap(dut):
    """CE rewrites whose incremental IPv4 checksum wraps, checked against scapy's checksum of the new header."""
    env = PortsEnv(dut, seed=591)
    ports = env.num_ports

    async def body():
        # every ECT frame behind the filler sees an occupancy above ECN_MAX and is marked
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, 0, regs.Q_ECN_MIN)] = 0
            queue_regs[(port, 0, regs.Q_ECN_MAX)] = 0
            queue_regs[(port, 0, regs.Q_ECN_SLOPE)] = 0
            queue_regs[(port, 0, regs.Q_FLOOR)] = 400
        await env.bring_up(qpns=QPNS[:ports], queue_regs=queue_regs, global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        env.keep_delivered = True
        env.host.pause = True
        env.credit_hold = True
        for port in range(ports):
            env.queue_frame(packets.udp_sized(2000, seed=port), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)

        psn = 0
        for checksum in CHECKSUMS:
            for ecn in (1, 2):
                for roce in (True, False):
                    for port in range(ports):
                        frame = ip_with_checksum(checksum, ecn, roce, QPNS[port], psn)
                        record = env.queue_frame(frame, port)
                        record.case = (checksum, ecn, roce)
                        psn += 1
        await env.wait_idle()
        records = [record for port in range(ports) for record in env.driver.ports[port].sent
                   if hasattr(record, "case")]
        unmarked = [record.case for record in records if not (record.outcome.forwarded and record.outcome.meta.mark)]
        if unmarked:
            env.error(f"the model leaves {len(unmarked)} cases unmarked: {unmarked[:4]}")
        env.host.pause = False
        env.credit_hold = False
        await env.drain()

        # the delivered header against scapy; 0x0000 and 0xFFFF both stand for a zero sum
        checked = 0
        for meta, data in env.delivered:
            pkt = Ether(data)
            if IP not in pkt or len(data) > 1000:
                continue
            seen = pkt[IP].chksum
            if pkt[IP].tos & 3 != 3:
                env.error(f"port {meta.port}: packet of checksum case without CE, TOS 0x{pkt[IP].tos:02x}")
            del pkt[IP].chksum
            recomputed = Ether(bytes(pkt))[IP].chksum
            header = bytes(data[14:34])
            if seen != recomputed and not (header_sum(header) == 0xFFFF and {seen, recomputed} == {0, 0xFFFF}):
                env.error(f"port {meta.port}: CE checksum 0x{seen:04x}, scapy 0x{recomputed:04x}")
            checked += 1
        env.log.info("%d rewritten checksums checked against scapy", checked)
        if checked != len(CHECKSUMS) * 4 * ports:
            env.error(f"{checked} rewritten packets checked, {len(CHECKSUMS) * 4 * ports} sent")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1000000)
