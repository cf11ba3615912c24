"""ICRC, IPv4 header checksum and length verdicts against zlib and the interface rules."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import rx_model as m

WATCHDOG = 400_000
GENERATOR_DIR = Path(__file__).resolve().parents[3] / "rtl" / "kp_icrc"


class Verdicts:
    """Collects verdicts and statistics events per port."""

    def __init__(self, dut, num_ports):
        self.dut = dut
        self.num_ports = num_ports
        self.by_port = {port: [] for port in range(num_ports)}
        self.events = {port: [0, 0, 0] for port in range(num_ports)}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            ev = int(dut.ic_ev.value)
            if int(dut.ic_vd_valid.value):
                data = int(dut.ic_vd_data.value)
                port = data & 3
                good = (data >> 2) & 1
                reason = (data >> 3) & 7
                assert good == (reason == m.VR_OK), f"good {good} with reason {reason}"
                self.by_port[port].append(reason)
                for k in range(3):
                    if (ev >> (port * 3 + k)) & 1:
                        self.events[port][k] += 1
                assert ev & ~(7 << (3 * port)) == 0, "event of another port with a verdict"
            else:
                assert ev == 0, "event without a verdict"


async def setup(dut):
    num_ports = int(dut.NUM_PORTS.value)
    bus = m.CellBus(dut, num_ports, WATCHDOG)
    await bus.start()
    return bus, Verdicts(dut, num_ports), num_ports


async def run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.0, extra=False):
    """frames: list of (port, frame_with_fcs, err); returns after every verdict has come."""
    per_port = {port: [] for port in range(num_ports)}
    expected = {port: [] for port in range(num_ports)}
    for port, frame, err in frames:
        per_port[port].extend(m.to_cells(frame, err))
        expected[port].append(m.verdict(frame, err))
    start = {port: len(verdicts.by_port[port]) for port in range(num_ports)}
    schedule = m.interleave(rng, per_port, gap_rate)
    enable = (lambda: rng.randrange(1 << num_ports)) if extra else None
    await bus.play(schedule, enable)
    await bus.wait(12)
    for port in range(num_ports):
        got = verdicts.by_port[port][start[port]:]
        assert len(got) == len(expected[port]), f"port {port}: {len(got)} verdicts for {len(expected[port])} frames"
        for index, (have, want) in enumerate(zip(got, expected[port])):
            assert have == want, (f"port {port} frame {index}: verdict {m.REASON_NAMES[have]}, "
                                  f"expected {m.REASON_NAMES[want]}")
    return expected


def count_reasons(expected):
    totals = {}
    for reasons in expected.values():
        for reason in reasons:
            totals[reason] = totals.get(reason, 0) + 1
    return totals


@cocotb.test()
async def random_lengths(dut):
    """RoCEv2 frames of 64 to 9216 bytes, zero to two tags, IPv4 with options and IPv6."""
    rng = random.Random(11)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for index in range(160):
        if index % 4 == 0:
            frame, _ = m.random_roce(rng, 64, 9216)
        else:
            frame, _ = m.random_roce(rng, 64, 400)
        frames.append((rng.randrange(num_ports), frame, 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng)
    assert count_reasons(expected) == {m.VR_OK: len(frames)}


@cocotb.test()
async def back_to_back_with_gating(dut):
    """Every cycle a cell, other units' clock enables at random."""
    rng = random.Random(12)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for _ in range(200):
        frame, _ = m.random_roce(rng, 64, 200)
        if rng.random() < 0.3:
            frame = bytearray(frame)
            frame[rng.randrange(14, len(frame) - 4)] ^= 1 << rng.randrange(8)
            frame = bytes(frame)
        frames.append((rng.randrange(num_ports), frame, 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, extra=True)
    assert len(count_reasons(expected)) > 1


@cocotb.test()
async def masked_and_covered_bytes(dut):
    """A masked field leaves the verdict alone; any other covered byte fails it."""
    rng = random.Random(13)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for _ in range(24):
        base, _ = m.random_roce(rng, 64, 300)
        info = m.parse(base)
        for offset in m.masked_offsets(base):
            frame = bytearray(base)
            frame[offset] ^= 0x5A
            frame = bytes(frame)
            if info.ipv == 4 and offset < info.l4off:
                frame = m.fix_ipv4_checksum(frame)
            assert m.verdict(frame) == m.VR_OK
            frames.append((rng.randrange(num_ports), frame, 0))
        ip_end = info.l3off + info.total
        keep_class = {info.l4off + 2, info.l4off + 3}
        if info.ipv == 6:
            keep_class.add(info.l3off + 6)
        covered = [o for o in range(info.l3off, ip_end) if o not in m.masked_offsets(base) and o not in keep_class]
        for offset in rng.sample(covered, 12):
            frame = bytearray(base)
            # the low nibble of the first IPv6 byte is traffic class, which is masked
            low_bit = 4 if (info.ipv == 6 and offset == info.l3off) else 0
            frame[offset] ^= 1 << rng.randrange(low_bit, 8)
            frame = bytes(frame)
            assert m.verdict(frame) != m.VR_OK, f"test frame still passes after a change at {offset}"
            frames.append((rng.randrange(num_ports), frame, 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.2)
    totals = count_reasons(expected)
    assert totals.get(m.VR_ICRC, 0) > 0 and totals.get(m.VR_OK, 0) > 0


@cocotb.test()
async def padding_and_length(dut):
    """Padded minimum frames, retained padding with tags, and length errors."""
    rng = random.Random(14)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for ntags in range(3):
        for payload in range(0, 8):
            frame = m.roce_frame(rng, ntags=ntags, ipv=4, payload=payload)
            # padding to the minimum, and retained padding of a tagged frame
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame, 60)), 0))
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame, 60 + 4 * ntags)), 0))
            # padding past the allowance
            frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(frame, 61 + 4 * ntags)), 0))
        # shorter than the IP length, and longer without the padding allowance
        frame = m.roce_frame(rng, ntags=ntags, ipv=6, payload=100)
        frames.append((rng.randrange(num_ports), m.with_fcs(frame[:-3]), 0))
        frames.append((rng.randrange(num_ports), m.with_fcs(frame + b"\x00"), 0))
        frame = m.roce_frame(rng, ntags=ntags, ipv=4, options=4, payload=64)
        frames.append((rng.randrange(num_ports), m.with_fcs(frame[:-1]), 0))
        frames.append((rng.randrange(num_ports), m.with_fcs(frame + b"\x00" * 70), 0))
    for _, frame, _ in frames:
        assert len(frame) >= 64
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.3)
    totals = count_reasons(expected)
    assert totals.get(m.VR_LENGTH, 0) >= 12 and totals.get(m.VR_OK, 0) >= 24
    # the one-tag 64-byte frame whose IP length implies less is legal
    legal = m.with_fcs(m.pad_frame(m.roce_frame(rng, ntags=1, ipv=4, payload=0), 64))
    assert len(legal) == 68 and m.verdict(legal) == m.VR_OK
    await run_frames(dut, bus, verdicts, num_ports, [(0, legal, 0)], rng)


@cocotb.test()
async def ipv4_checksum_errors(dut):
    """A wrong IPv4 header checksum, with and without options."""
    rng = random.Random(15)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for options in range(11):
        for ntags in range(3):
            frame = bytearray(m.roce_frame(rng, ntags=ntags, ipv=4, options=options, payload=rng.randrange(64)))
            l3off = 14 + 4 * ntags
            frame[l3off + 10] ^= 1 << rng.randrange(8)
            frames.append((rng.randrange(num_ports), m.with_fcs(bytes(frame)), 0))
            good = m.roce_frame(rng, ntags=ntags, ipv=4, options=options, payload=rng.randrange(64))
            frames.append((rng.randrange(num_ports), m.with_fcs(good), 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.1)
    totals = count_reasons(expected)
    assert totals.get(m.VR_IPCSUM, 0) == 33 and totals.get(m.VR_OK, 0) == 33
    for port in range(num_ports):
        assert verdicts.events[port][0] == sum(1 for r in expected[port] if r == m.VR_IPCSUM)


@cocotb.test()
async def cell_errors_and_other_frames(dut):
    """Cell error flags take precedence; non-IP and non-RoCE frames pass."""
    rng = random.Random(16)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for kind in ("arp", "three_tags", "v6_ext", "v4_fragment", "v4_offset", "other_port", "tcp"):
        frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.other_frame(rng, kind))), 0))
    frames.append((rng.randrange(num_ports), m.with_fcs(m.pad_frame(m.ihl_small_frame(rng))), 0))
    for err in (m.CERR_FCS, m.CERR_OVERSIZE, m.CERR_ABORT, m.CERR_FCS | m.CERR_ABORT):
        for _ in range(3):
            frame, _ = m.random_roce(rng, 64, 300)
            bad = bytearray(frame)
            bad[rng.randrange(14, len(bad) - 4)] ^= 0xFF
            frames.append((rng.randrange(num_ports), bytes(bad), err))
            frames.append((rng.randrange(num_ports), frame, err))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.2)
    totals = count_reasons(expected)
    assert totals.get(m.VR_OK, 0) == 8
    assert totals.get(m.VR_ABORT, 0) == 12 and totals.get(m.VR_FCS, 0) == 6 and totals.get(m.VR_OVERSIZE, 0) == 6
    for port in range(num_ports):
        assert verdicts.events[port] == [0, 0, 0]


@cocotb.test()
async def zero_byte_abort_cells(dut):
    """A frame ended by an empty abort cell fails with ABORT, whatever it held."""
    rng = random.Random(17)
    bus, verdicts, num_ports = await setup(dut)
    per_port = {port: [] for port in range(num_ports)}
    count = {port: 0 for port in range(num_ports)}
    for index in range(40):
        port = rng.randrange(num_ports)
        frame, _ = m.random_roce(rng, 64, 400)
        frame = frame[:64 * max(1, len(frame) // 64)]
        per_port[port].extend(m.abort_cells(frame) if index % 2 else m.to_cells(m.random_roce(rng, 64, 300)[0]))
        count[port] += 1
    start = {port: len(verdicts.by_port[port]) for port in range(num_ports)}
    await bus.play(m.interleave(rng, per_port, 0.1))
    await bus.wait(12)
    for port in range(num_ports):
        got = verdicts.by_port[port][start[port]:]
        assert len(got) == count[port]
        assert set(got) <= {m.VR_OK, m.VR_ABORT} and (m.VR_ABORT in got or count[port] < 3)


@cocotb.test()
async def short_and_mangled_headers(dut):
    """One- and two-cell frames cut inside their headers, with odd IP lengths, checked against the rules."""
    rng = random.Random(18)
    bus, verdicts, num_ports = await setup(dut)
    frames = []
    for _ in range(300):
        ntags = rng.randrange(3)
        ipv = rng.choice((4, 4, 6))
        frame = bytearray(m.roce_frame(rng, ntags=ntags, ipv=ipv, options=rng.randrange(11) if ipv == 4 else 0,
                                       payload=rng.randrange(40)))
        l3off = 14 + 4 * ntags
        size = rng.choice((60, 60 + 4 * ntags, 64, 70, 96, 124, 125, len(frame)))
        frame = bytearray(m.pad_frame(bytes(frame[:size]), size))
        if rng.random() < 0.5:
            length = rng.choice((0, 2, 3, 4, 20, 24, size - l3off, size - l3off - 1))
            if ipv == 4:
                frame[l3off + 2:l3off + 4] = max(0, length).to_bytes(2, "big")
            else:
                frame[l3off + 4:l3off + 6] = max(0, length - 40).to_bytes(2, "big")
        framed = m.with_fcs(bytes(frame))
        if ipv == 4 and rng.random() < 0.7 and l3off + 4 * (framed[l3off] & 15) <= len(framed) - 4:
            framed = m.with_fcs(m.fix_ipv4_checksum(framed)[:-4])
        frames.append((rng.randrange(num_ports), framed, 0))
    expected = await run_frames(dut, bus, verdicts, num_ports, frames, rng, gap_rate=0.1)
    totals = count_reasons(expected)
    assert len(totals) >= 4, totals


@cocotb.test()
async def constant_table_is_current(dut):
    """The committed constant table is what its generator writes today."""
    del dut
    sys.path.insert(0, str(GENERATOR_DIR))
    import gen_icrc_table  # noqa: E402

    committed = Path(gen_icrc_table.include_path()).read_text()
    assert committed == gen_icrc_table.render(), "kp_icrc_table.vh differs from its generator's output"
