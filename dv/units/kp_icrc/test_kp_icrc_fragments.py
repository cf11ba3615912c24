import random

import cocotb
from scapy.layers.inet import IP, UDP
from scapy.packet import Raw

import rx_model as m
from test_kp_icrc import count_reasons, run_frames, setup


@cocotb.test()
async def fragment_offsets(dut):
    """An IPv4 fragment is not RoCEv2 whichever bits of its offset are set, so its ICRC is not checked."""
    rng = random.Random(22)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for offset in (0x001, 0x080, 0x0FF, 0x100, 0x200, 0x400, 0x800, 0x1000, 0x1F00, 0x1FFF):
        payload = Raw(bytes(rng.randrange(256) for _ in range(40)))
        packet = m.l2_header(rng.randrange(3)) / IP(src="10.0.0.1", dst="10.0.0.2", frag=offset) \
            / UDP(dport=m.ROCE_PORT) / payload
        frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(bytes(packet))), 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.2)
    assert count_reasons(expected) == {m.VR_OK: len(frames)}
