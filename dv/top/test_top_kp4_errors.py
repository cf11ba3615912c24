import random

import cocotb

from kp4env import PortsEnv
from kpenv import packets, random_pause, regs, watchdog

QPNS = (0x00C301, 0x00C402, 0x01C503, 0x00C604)
UNKNOWN = 0x00C3FF
OTHER_TAG = 0x01C301
# one MAX_FRAME a port, the last one above the largest stored value
MAX_FRAME = (9216, 1518, 4000, 0x3FFF)
STORED_MAX = (9216, 1518, 4000, 16320)


def cases(rng, port):
    """(name, wire, fcs_error) of every error case of one port."""
    limit = STORED_MAX[port]
    qpn = QPNS[port]
    length = rng.choice([60, 61, 130, 700, min(limit - 4, 1400)])
    tags = rng.choice([(), ((packets.TPID_CTAG, 0, 9),), ((packets.TPID_STAG, 0, 9), (packets.TPID_CTAG, 0, 5))])
    l3off = 14 + 4 * len(tags)
    over = limit - 4 + rng.randint(1, 300)
    fcs = packets.with_fcs
    return [
        ("fcs_roce", fcs(packets.roce_sized(qpn, length, psn=1, tags=tags)), True),
        ("fcs_udp", fcs(packets.udp_sized(length, tags=tags)), True),
        ("runt", packets.udp_sized(60)[:rng.randint(1, 59)] + b"\x00\x00\x00\x00", False),
        ("runt_fcs", bytes(63), True),
        ("oversize_roce", fcs(packets.roce_sized(qpn, over, psn=2)), False),
        ("oversize_raw", fcs(packets.raw_l2(limit - 3)), False),
        ("at_max_frame", fcs(packets.roce_sized(qpn, limit - 4, psn=20)), False),
        ("bad_icrc", fcs(packets.roce_sized(qpn, length, psn=3, tags=tags, bad_icrc=True)), False),
        ("bad_icrc_v6", fcs(packets.roce_sized(qpn, max(length, 80), psn=3, ipv=6, bad_icrc=True)), False),
        ("bad_ipcsum_roce", fcs(packets.corrupt_ipv4_checksum(packets.roce_sized(qpn, length, psn=4, tags=tags),
                                                               l3off)), False),
        ("bad_ipcsum_udp", fcs(packets.corrupt_ipv4_checksum(packets.udp_sized(length), 14)), False),
        ("length_long_ip", fcs(packets.set_ip_length(packets.roce_sized(qpn, 200, psn=5), 14, 2)), False),
        ("length_short_ip", fcs(packets.set_ip_length(packets.udp_sized(200), 14, -3)), False),
        ("length_v6", fcs(packets.roce_sized(qpn, 200, ipv=6, psn=6) + b"\x00" * 4), False),
        ("unknown_qp", fcs(packets.roce_sized(UNKNOWN, length, psn=7)), False),
        ("unknown_tag", fcs(packets.roce_sized(OTHER_TAG, length, psn=8)), False),
    ]


@cocotb.test()
async def kp4_errors_all_ports(dut):
    """FCS, runt and oversize against each port's own MAX_FRAME, with the packet errors, on all ports at once."""
    env = PortsEnv(dut, seed=511)
    rng = random.Random(511)

    async def body():
        await env.bring_up(qpns=QPNS, port_regs={regs.P_MAX_FRAME: lambda port: MAX_FRAME[port]})
        for port in range(4):
            stored = await env.read(regs.port_reg(port, regs.P_MAX_FRAME))
            if stored != STORED_MAX[port]:
                env.error(f"port {port}: MAX_FRAME reads {stored} after writing {MAX_FRAME[port]}")
        env.host.set_pause_generator(random_pause(rng, 0.3))
        records = []
        for _round in range(3):
            lists = []
            for port in range(4):
                items = cases(rng, port)
                rng.shuffle(items)
                lists.append(items)
            for index in range(len(lists[0])):
                for port in range(4):
                    name, wire, fcs_error = lists[port][index]
                    good = packets.roce_sized(QPNS[port], rng.randint(60, 1400), psn=100 + index)
                    env.queue_frame(good, port)
                    records.append((port, name, env.queue_wire(wire, port, fcs_error=fcs_error, label=name)))
                await env.wait_sent(limit=24)
        for port in range(4):
            env.queue_frame(packets.roce_sized(QPNS[port], 500, psn=999), port)
        await env.wait_idle()
        for port, name, record in records:
            if record.outcome is None:
                continue
            if name == "at_max_frame":
                if not record.outcome.forwarded:
                    env.error(f"port {port}: a frame of exactly MAX_FRAME is not forwarded by the model")
            elif record.outcome.forwarded:
                env.error(f"port {port}: case {name} is forwarded by the model")
        await env.finish_ports(qpns=QPNS)
        for port in range(4):
            counts = {name: env.model.port_stats[port][name] for name in
                      ("DROP_RUNT", "DROP_FCS", "DROP_OVERSIZE", "DROP_ICRC", "DROP_IPCSUM", "DROP_LENGTH",
                       "DROP_UNKNOWN_QP")}
            env.log.info("port %d: %s", port, counts)
            if not all(counts.values()):
                env.error(f"port {port}: a drop counter stayed at zero in the model: {counts}")
        env.check()

    await watchdog(body(), 3000000)
