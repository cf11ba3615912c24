import random

import cocotb

from kpenv import KpEnv, packets, random_pause, watchdog

QPN = 0x00C301
UNKNOWN = 0x00C302
OTHER_TAG = 0x01C301


@cocotb.test()
async def frame_and_packet_errors(dut):
    """FCS, runt, oversize, bad ICRC, bad IPv4 checksum, length mismatch and unknown QP, between good frames."""
    env = KpEnv(dut, seed=41)
    rng = random.Random(41)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.mac.set_pause_generator(random_pause(rng, 0.2))
        env.host.set_pause_generator(random_pause(rng, 0.3))
        psn = 0

        async def good():
            nonlocal psn
            psn += 1
            await env.send(packets.roce_sized(QPN, rng.randint(60, 1500), psn=psn), label=f"good {psn}")

        cases = []
        for round_index in range(4):
            length = rng.choice([60, 61, 130, 700, 4000, 9212])
            tags = rng.choice([(), ((packets.TPID_CTAG, 0, 9),)])
            cases += [
                ("fcs_roce", lambda length=length, tags=tags: env.send(packets.roce_sized(QPN, length, psn=1), fcs_error=True)),
                ("fcs_udp", lambda length=length, tags=tags: env.send(packets.udp_sized(length), fcs_error=True)),
                ("runt", lambda length=length, tags=tags: env.send_wire(packets.udp_sized(60)[:rng.randint(1, 59)] + b"\x00\x00\x00\x00")),
                ("runt_fcs", lambda length=length, tags=tags: env.send_wire(bytes(63), fcs_error=True)),
                ("oversize_roce", lambda length=length, tags=tags: env.send(packets.roce_sized(QPN, 9213 + rng.randint(0, 700), psn=2))),
                ("oversize_raw", lambda length=length, tags=tags: env.send(packets.raw_l2(9213))),
                ("bad_icrc", lambda length=length, tags=tags: env.send(packets.roce_sized(QPN, length, psn=3, tags=tags, bad_icrc=True))),
                ("bad_icrc_v6", lambda length=length, tags=tags: env.send(packets.roce_sized(QPN, max(length, 80), psn=3, ipv=6, bad_icrc=True))),
                ("bad_ipcsum_roce", lambda length=length, tags=tags: env.send(packets.corrupt_ipv4_checksum(
                    packets.roce_sized(QPN, length, psn=4, tags=tags), 14 + 4 * len(tags)))),
                ("bad_ipcsum_udp", lambda length=length, tags=tags: env.send(packets.corrupt_ipv4_checksum(packets.udp_sized(length), 14))),
                ("length_long_ip", lambda length=length, tags=tags: env.send(packets.set_ip_length(packets.roce_sized(QPN, max(length, 200), psn=5), 14, 2))),
                ("length_short_ip", lambda length=length, tags=tags: env.send(packets.set_ip_length(packets.udp_sized(max(length, 200)), 14, -3))),
                ("length_v6", lambda length=length, tags=tags: env.send(packets.roce_sized(QPN, max(length, 200), ipv=6, psn=6) + b"\x00" * 4)),
                ("unknown_qp", lambda length=length, tags=tags: env.send(packets.roce_sized(UNKNOWN, length, psn=7))),
                ("unknown_tag", lambda length=length, tags=tags: env.send(packets.roce_sized(OTHER_TAG, length, psn=8))),
            ]
        rng.shuffle(cases)
        records = []
        for name, case in cases:
            await good()
            env.next_label = name
            records.append((name, await case()))
        await good()
        await env.wait_mac()
        for name, record in records:
            if record.outcome.forwarded:
                env.error(f"case {name} is forwarded by the model")
        await env.finish(qpns=[QPN])

    await watchdog(body(), 1500000)
