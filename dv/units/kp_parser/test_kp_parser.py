"""Header events of the parser against scapy-built frames and the interface rules."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "kp_icrc"))
import rx_model as m  # noqa: E402

WATCHDOG = 200_000
PRIOS = 8
DSCPS = 64


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class Config:
    def __init__(self, num_ports, rng=None):
        self.trust = [0] * num_ports
        self.default = [p % PRIOS for p in range(num_ports)]
        self.pcp = [list(range(PRIOS)) for _ in range(num_ports)]
        self.dscp = [[d >> 3 for d in range(DSCPS)] for _ in range(num_ports)]
        self.max_frame = [9216] * num_ports
        if rng is not None:
            for port in range(num_ports):
                self.trust[port] = rng.randrange(2)
                self.default[port] = rng.randrange(PRIOS)
                self.pcp[port] = [rng.randrange(PRIOS) for _ in range(PRIOS)]
                self.dscp[port] = [rng.randrange(PRIOS) for _ in range(DSCPS)]
                self.max_frame[port] = rng.choice((1518, 9216, 16383, 64, 65, 4000))

    def apply(self, dut):
        dut.cs_trust_dscp.value = pack(self.trust, 1)
        dut.cs_default_prio.value = pack(self.default, 3)
        dut.cs_pcp_map.value = pack([pack(table, 3) for table in self.pcp], 24)
        dut.cs_dscp_map.value = pack([pack(table, 3) for table in self.dscp], 192)
        dut.cs_max_frame.value = pack(self.max_frame, 14)

    def expect(self, port, frame_fcs):
        info = m.parse(frame_fcs)
        event = {"port": port, "roce": int(info.roce), "ipv": {0: 0, 4: 1, 6: 2}[info.ipv],
                 "l3off": info.l3off, "ecn": (info.tclass & 3) if info.ipv else 0,
                 "cells": m.charge_cells(frame_fcs, self.max_frame[port])}
        if info.roce:
            event["prio"] = self.dscp[port][info.tclass >> 2] if self.trust[port] else self.pcp[port][info.pcp]
            event["opcode"], event["qpn"], event["psn"] = m.bth_fields(frame_fcs, info)
        else:
            event["prio"] = self.default[port]
            event["opcode"] = event["qpn"] = event["psn"] = 0
        return event


def decode(word):
    return {"port": word & 3, "prio": (word >> 2) & 7, "roce": (word >> 5) & 1,
            "qpn": (word >> 6) & 0xFFFFFF, "opcode": (word >> 30) & 0xFF, "psn": (word >> 38) & 0xFFFFFF,
            "ipv": (word >> 62) & 3, "l3off": (word >> 64) & 31, "ecn": (word >> 69) & 3,
            "cells": (word >> 71) & 0xFF}


class Events:
    def __init__(self, dut, num_ports):
        self.dut = dut
        self.by_port = {port: [] for port in range(num_ports)}
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.pa_he_valid.value):
                event = decode(int(self.dut.pa_he_data.value))
                self.by_port[event["port"]].append(event)


async def setup(dut, config=None):
    num_ports = int(dut.NUM_PORTS.value)
    config = config or Config(num_ports)
    config.apply(dut)
    bus = m.CellBus(dut, num_ports, WATCHDOG)
    await bus.start()
    return bus, Events(dut, num_ports), config, num_ports


async def check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.0, extra=False):
    """frames: list of (port, frame_with_fcs); compares every header event in per-port order."""
    per_port = {port: [] for port in range(num_ports)}
    expected = {port: [] for port in range(num_ports)}
    for port, frame in frames:
        per_port[port].extend(m.to_cells(frame))
        expected[port].append(config.expect(port, frame))
    start = {port: len(events.by_port[port]) for port in range(num_ports)}
    enable = (lambda: rng.randrange(1 << num_ports)) if extra else None
    await bus.play(m.interleave(rng, per_port, gap_rate), enable)
    await bus.wait(8)
    for port in range(num_ports):
        got = events.by_port[port][start[port]:]
        assert len(got) == len(expected[port]), f"port {port}: {len(got)} events for {len(expected[port])} frames"
        for index, (have, want) in enumerate(zip(got, expected[port])):
            assert have == want, f"port {port} frame {index}: {have} expected {want}"
    return expected


@cocotb.test()
async def supported_forms(dut):
    """Zero to two tags, IPv4 with every IHL from 5 to 15, IPv6; fields known from construction."""
    rng = random.Random(21)
    bus, events, config, num_ports = await setup(dut)
    frames = []
    built = []
    for ntags in range(3):
        for outer_stag in (False, True):
            for ipv, options in [(6, 0)] + [(4, o) for o in range(11)]:
                port = rng.randrange(num_ports)
                fields = {"qpn": rng.randrange(1 << 24), "psn": rng.randrange(1 << 24), "opcode": rng.randrange(256),
                          "pcp": rng.randrange(8), "dscp": rng.randrange(64), "ecn": rng.randrange(4)}
                frame = m.roce_frame(rng, ntags=ntags, ipv=ipv, options=options, payload=rng.randrange(200),
                                     outer_stag=outer_stag, **fields)
                frame = m.with_fcs(m.pad_frame(frame))
                frames.append((port, frame))
                built.append((port, ntags, ipv, fields))
    await check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.2)
    seen = {port: 0 for port in range(num_ports)}
    for port, ntags, ipv, fields in built:
        event = events.by_port[port][seen[port]]
        seen[port] += 1
        assert event["roce"] == 1 and event["qpn"] == fields["qpn"] and event["psn"] == fields["psn"]
        assert event["opcode"] == fields["opcode"] and event["ecn"] == fields["ecn"]
        assert event["l3off"] == 14 + 4 * ntags and event["ipv"] == (1 if ipv == 4 else 2)
        assert event["prio"] == (fields["pcp"] if ntags else 0)


@cocotb.test()
async def unsupported_forms(dut):
    """Three tags, IPv6 extension header, fragments, IHL below 5, another UDP port, ARP, TCP."""
    rng = random.Random(22)
    config = Config(int(dut.NUM_PORTS.value))
    config.default = [(3 + p) % 8 for p in range(len(config.default))]
    bus, events, config, num_ports = await setup(dut, config)
    frames = []
    for ntags in range(3):
        for kind in ("arp", "v6_ext", "v4_fragment", "v4_offset", "other_port", "tcp"):
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.other_frame(rng, kind, ntags=ntags)))))
        frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.ihl_small_frame(rng, ntags)))))
    frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.other_frame(rng, "three_tags")))))
    expected = await check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.3)
    for port, reasons in expected.items():
        for event in reasons:
            assert event["roce"] == 0 and event["prio"] == config.default[port]


@cocotb.test()
async def charge_in_cells(dut):
    """The charge for IP lengths around cell boundaries, padding, length errors and non-IP frames."""
    rng = random.Random(23)
    num_ports = int(dut.NUM_PORTS.value)
    config = Config(num_ports)
    config.max_frame = [(9216, 16383, 65, 1500)[p % 4] for p in range(num_ports)]
    bus, events, config, num_ports = await setup(dut, config)
    frames = []
    for ntags in range(3):
        for payload in list(range(0, 12)) + [60, 61, 62, 63, 64, 65, 124, 125, 126, 127, 128, 129, 8000]:
            ipv = rng.choice((4, 6))
            frame = m.roce_frame(rng, ntags=ntags, ipv=ipv, payload=payload)
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame, 60 + 4 * ntags))))
        frame = m.roce_frame(rng, ntags=ntags, ipv=4, payload=300)
        frames.append((rng.randrange(num_ports), m.with_fcs(frame[:150])))
        frames.append((rng.randrange(num_ports), m.with_fcs(frame + bytes(100))))
        frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.other_frame(rng, "arp", ntags=ntags)))))
        # small IP packets, where the padded length sets the charge
        for size in (0, 4, 8, 12, 16, 20):
            small = bytes(m.l2_header(ntags) / m.IP(src="10.0.0.1", dst="10.0.0.2") / m.UDP(dport=1000)
                          / m.Raw(bytes(size)))
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(small, 60 + 4 * ntags))))
    frames.append((0, m.with_fcs(m.pad_frame(m.roce_frame(rng, ipv=4, payload=0)))))
    # IPv6 payload length at its maximum saturates the charge
    big = bytearray(m.roce_frame(rng, ipv=6, payload=40))
    big[18:20] = b"\xff\xff"
    frames.append((0, m.with_fcs(bytes(big))))
    expected = await check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.1)
    charges = {event["cells"] for events_of_port in expected.values() for event in events_of_port}
    assert 255 in charges and 2 in charges and 1 in charges


@cocotb.test()
async def priority_tables(dut):
    """Random PCP and DSCP tables, both trust modes, per port."""
    rng = random.Random(24)
    num_ports = int(dut.NUM_PORTS.value)
    for trust in (0, 1):
        config = Config(num_ports, rng)
        config.trust = [trust ^ (p & 1) for p in range(num_ports)]
        bus, events, config, num_ports = await setup(dut, config)
        frames = []
        for _ in range(120):
            ntags = rng.randrange(3)
            frame = m.roce_frame(rng, ntags=ntags, ipv=rng.choice((4, 6)), payload=rng.randrange(80),
                                 pcp=rng.randrange(8), dscp=rng.randrange(64), ecn=rng.randrange(4))
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame))))
        await check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.1)


@cocotb.test()
async def short_frames(dut):
    """Frames that end inside the IP, UDP or transport header read zero past their end."""
    rng = random.Random(25)
    bus, events, config, num_ports = await setup(dut)
    frames = []
    for ntags in range(3):
        for ipv, options in ((6, 0), (4, 0), (4, 6), (4, 10)):
            frame = m.roce_frame(rng, ntags=ntags, ipv=ipv, options=options, payload=0)
            for size in (60, 64, 65, 66, 70, 80, 96, 100):
                frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame[:size], size))))
    expected = await check_frames(bus, events, config, num_ports, frames, rng, gap_rate=0.1)
    ipvs = {event["ipv"] for events_of_port in expected.values() for event in events_of_port}
    assert ipvs == {1, 2}


@cocotb.test()
async def random_interleaved(dut):
    """Back-to-back cells of random frames on every port, with other units' clock enables."""
    rng = random.Random(26)
    num_ports = int(dut.NUM_PORTS.value)
    bus, events, config, num_ports = await setup(dut, Config(num_ports, rng))
    frames = []
    for _ in range(300):
        port = rng.randrange(num_ports)
        choice = rng.random()
        if choice < 0.7:
            frame, _ = m.random_roce(rng, 64, 700)
        elif choice < 0.8:
            frame = m.with_fcs(m.pad_frame(m.ihl_small_frame(rng, rng.randrange(3))))
        else:
            kind = rng.choice(("arp", "v6_ext", "v4_fragment", "other_port", "tcp", "three_tags"))
            frame = m.with_fcs(m.pad_frame(m.other_frame(rng, kind, ntags=rng.randrange(3))))
        frames.append((port, frame))
    await check_frames(bus, events, config, num_ports, frames, rng, extra=True)


@cocotb.test()
async def zero_byte_abort_cells(dut):
    """A frame ended by an empty abort cell still gives one header event from its first cells."""
    rng = random.Random(27)
    bus, events, config, num_ports = await setup(dut)
    per_port = {port: [] for port in range(num_ports)}
    expected = {port: [] for port in range(num_ports)}
    for _ in range(60):
        port = rng.randrange(num_ports)
        frame, _ = m.random_roce(rng, 64, 400)
        frame = frame[:64 * max(1, len(frame) // 64)]
        per_port[port].extend(m.abort_cells(frame))
        expected[port].append(config.expect(port, frame))
    start = {port: len(events.by_port[port]) for port in range(num_ports)}
    await bus.play(m.interleave(rng, per_port, 0.1))
    await bus.wait(8)
    for port in range(num_ports):
        got = events.by_port[port][start[port]:]
        assert len(got) == len(expected[port])
        for have, want in zip(got, expected[port]):
            assert have == want, f"port {port}: {have} expected {want}"
