"""Frames built with scapy, the receive-side reference checks and a cell bus driver.

The checks follow the design's interface description and use zlib for every CRC,
so that nothing here is derived from the RTL.
"""

import struct
import zlib
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from scapy.layers.inet import IP, UDP, IPOption_NOP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrRouting
from scapy.layers.l2 import ARP, Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
CELL_BYTES = 64
ROCE_PORT = 4791
TAG_TYPES = (0x8100, 0x88A8)

# cell error bits and verdict reasons
CERR_FCS = 1
CERR_OVERSIZE = 2
CERR_ABORT = 4
VR_OK = 0
VR_FCS = 1
VR_OVERSIZE = 2
VR_ABORT = 3
VR_IPCSUM = 4
VR_ICRC = 5
VR_LENGTH = 6
REASON_NAMES = {0: "OK", 1: "FCS", 2: "OVERSIZE", 3: "ABORT", 4: "IPCSUM", 5: "ICRC", 6: "LENGTH"}


def be16(data, offset):
    return (data[offset] << 8) | data[offset + 1]


def be24(data, offset):
    return (data[offset] << 16) | (data[offset + 1] << 8) | data[offset + 2]


# ---------------------------------------------------------------- frame building


def l2_header(ntags, pcp=0, vlan=5, outer_stag=False, third_tag=False):
    packet = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if ntags >= 1:
        if outer_stag:
            packet = packet / Dot1AD(prio=pcp, vlan=vlan)
        else:
            packet = packet / Dot1Q(prio=pcp, vlan=vlan)
    if ntags >= 2:
        packet = packet / Dot1Q(prio=(pcp + 1) & 7, vlan=vlan + 1)
    if third_tag:
        packet = packet / Dot1Q(prio=0, vlan=vlan + 2)
    return packet


def bth(opcode, qpn, psn, resv=0):
    """Base transport header: opcode, flags, pkey, resv8a, dest QP, ack bit, PSN."""
    return bytes([opcode, 0x40, 0xFF, 0xFF, resv]) + qpn.to_bytes(3, "big") + bytes([0x80]) + psn.to_bytes(3, "big")


def icrc_masked(l3, ipv, l4off_in_l3):
    """The covered bytes with the variant fields set to ones."""
    data = bytearray(l3)
    if ipv == 4:
        for offset in (1, 8, 10, 11):
            data[offset] = 0xFF
    else:
        data[0] |= 0x0F
        for offset in (1, 2, 3, 7):
            data[offset] = 0xFF
    for offset in (6, 7, 12):
        position = l4off_in_l3 + offset
        if position < len(data):
            data[position] = 0xFF
    return bytes(data)


def icrc_value(l3, ipv, l4off_in_l3):
    return zlib.crc32(b"\xff" * 8 + icrc_masked(l3, ipv, l4off_in_l3))


def roce_frame(rng, ntags=0, ipv=4, options=0, payload=16, pcp=0, dscp=0, ecn=0, qpn=None, psn=None,
               opcode=None, outer_stag=False, pad_to=None, sport=None):
    """A RoCEv2 frame without FCS and with a correct ICRC."""
    qpn = rng.randrange(1 << 24) if qpn is None else qpn
    psn = rng.randrange(1 << 24) if psn is None else psn
    opcode = rng.randrange(256) if opcode is None else opcode
    body = bth(opcode, qpn, psn, resv=rng.randrange(256)) + bytes(rng.randrange(256) for _ in range(payload))
    icrc_slot = b"\x00" * 4
    udp = UDP(sport=sport if sport is not None else rng.randrange(49152, 65536), dport=ROCE_PORT)
    tos = (dscp << 2) | ecn
    if ipv == 4:
        l3 = IP(src="10.0.0.1", dst="10.0.0.2", tos=tos, ttl=rng.randrange(1, 256), flags="DF",
                id=rng.randrange(65536), options=[IPOption_NOP() for _ in range(4 * options)])
        l4off = 20 + 4 * options
    else:
        l3 = IPv6(src="fd00::1", dst="fd00::2", tc=tos, fl=rng.randrange(1 << 20), hlim=rng.randrange(1, 256))
        l4off = 40
    packet = l2_header(ntags, pcp=pcp, outer_stag=outer_stag) / l3 / udp / Raw(body + icrc_slot)
    raw = bytearray(bytes(packet))
    l3off = 14 + 4 * ntags
    crc = icrc_value(raw[l3off:-4], ipv, l4off)
    raw[-4:] = struct.pack("<I", crc)
    if pad_to is not None and len(raw) < pad_to:
        raw += bytes(pad_to - len(raw))
    return bytes(raw)


def other_frame(rng, kind, ntags=0, pcp=0):
    """Frames that are never RoCEv2."""
    if kind == "three_tags":
        l2 = l2_header(2, pcp=pcp, third_tag=True)
    else:
        l2 = l2_header(ntags, pcp=pcp)
    payload = Raw(bytes(rng.randrange(256) for _ in range(40)))
    if kind == "arp":
        packet = l2 / ARP(psrc="10.0.0.1", pdst="10.0.0.2")
    elif kind == "three_tags":
        packet = l2 / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(dport=ROCE_PORT) / payload
    elif kind == "v6_ext":
        packet = l2 / IPv6(src="fd00::1", dst="fd00::2") / IPv6ExtHdrRouting() / UDP(dport=ROCE_PORT) / payload
    elif kind == "v4_fragment":
        packet = l2 / IP(src="10.0.0.1", dst="10.0.0.2", flags="MF") / UDP(dport=ROCE_PORT) / payload
    elif kind == "v4_offset":
        packet = l2 / IP(src="10.0.0.1", dst="10.0.0.2", frag=3) / UDP(dport=ROCE_PORT) / payload
    elif kind == "other_port":
        packet = l2 / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(dport=4792) / payload
    elif kind == "tcp":
        packet = l2 / IP(src="10.0.0.1", dst="10.0.0.2", proto=6) / payload
    else:
        raise ValueError(kind)
    return bytes(packet)


def ihl_small_frame(rng, ntags=0):
    """IPv4 with IHL 4: the header is rewritten after scapy builds it."""
    packet = l2_header(ntags) / IP(src="10.0.0.1", dst="10.0.0.2") / UDP(dport=ROCE_PORT) / Raw(bytes(40))
    raw = bytearray(bytes(packet))
    l3off = 14 + 4 * ntags
    raw[l3off] = 0x44
    return bytes(raw)


def pad_frame(frame, minimum=60):
    if len(frame) < minimum:
        frame = frame + bytes(minimum - len(frame))
    return frame


def with_fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame))


# ---------------------------------------------------------------- reference parse and checks


@dataclass
class Parsed:
    ntags: int
    l3off: int
    pcp: int
    ipv: int = 0
    hdr_len: int = 0
    total: int = 0
    tclass: int = 0
    proto: int = 0
    frag: bool = False
    roce: bool = False
    l4off: int = 0


def parse(frame_fcs):
    """Header fields by the interface rules, from the first 128 bytes of the frame as it is
    on the cell bus (FCS included), reading zero past its end."""
    data = bytes(frame_fcs[:128]) + bytes(128 + 64)
    ntags = 0
    offset = 12
    while ntags < 3 and be16(data, offset) in TAG_TYPES:
        ntags += 1
        offset += 4
    pcp = data[14] >> 5 if ntags else 0
    result = Parsed(ntags=ntags, l3off=14 + 4 * min(ntags, 2), pcp=pcp)
    if ntags > 2:
        return result
    etype = be16(data, offset)
    l3off = result.l3off
    if etype == 0x0800:
        ihl = data[l3off] & 0x0F
        if ihl < 5:
            return result
        result.ipv = 4
        result.hdr_len = 4 * ihl
        result.total = be16(data, l3off + 2)
        result.tclass = data[l3off + 1]
        result.proto = data[l3off + 9]
        result.frag = (be16(data, l3off + 6) & 0x3FFF) != 0
    elif etype == 0x86DD:
        result.ipv = 6
        result.hdr_len = 40
        result.total = 40 + be16(data, l3off + 4)
        result.tclass = ((data[l3off] & 0x0F) << 4) | (data[l3off + 1] >> 4)
        result.proto = data[l3off + 6]
    else:
        return result
    result.l4off = l3off + result.hdr_len
    if (result.ipv == 6 or not result.frag) and result.proto == 17:
        result.roce = be16(data, result.l4off + 2) == ROCE_PORT
    return result


def bth_fields(frame_fcs, info):
    """Opcode, destination QP and PSN, reading zero past the end of the frame."""
    data = bytes(frame_fcs[:128]) + bytes(128 + 64)
    bth = info.l4off + 8
    return data[bth], be24(data, bth + 5), be24(data, bth + 9)


def ipv4_checksum_ok(data, l3off, hdr_len):
    total = 0
    for offset in range(l3off, l3off + hdr_len, 2):
        total += be16(data, offset)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


def verdict(frame_fcs, err=0):
    """Expected verdict reason of a frame as it appears on the cell bus."""
    if err & CERR_ABORT:
        return VR_ABORT
    if err & CERR_FCS:
        return VR_FCS
    if err & CERR_OVERSIZE:
        return VR_OVERSIZE
    info = parse(frame_fcs)
    if not info.ipv:
        return VR_OK
    size = len(frame_fcs) - 4
    ip_end = info.l3off + info.total
    if size < ip_end or (size > ip_end and size > 60 + 4 * info.ntags):
        return VR_LENGTH
    if info.ipv == 4:
        if info.l3off + info.hdr_len > size or not ipv4_checksum_ok(frame_fcs, info.l3off, info.hdr_len):
            return VR_IPCSUM
    if info.roce:
        if info.total < 4:
            return VR_ICRC
        covered = frame_fcs[info.l3off:ip_end - 4]
        expect = icrc_value(covered, info.ipv, info.hdr_len)
        got = int.from_bytes(frame_fcs[ip_end - 4:ip_end], "little")
        if expect != got:
            return VR_ICRC
    return VR_OK


def masked_offsets(frame_fcs):
    """Frame offsets of the bytes that the ICRC does not cover by value."""
    info = parse(frame_fcs)
    base = info.l3off
    if info.ipv == 4:
        fields = [base + 1, base + 8, base + 10, base + 11]
    else:
        fields = [base + 1, base + 2, base + 3, base + 7]
    fields += [info.l4off + 6, info.l4off + 7, info.l4off + 8 + 4]
    return fields


def fix_ipv4_checksum(frame_fcs):
    """Rewrites the IPv4 header checksum, as a router does after changing TOS or TTL."""
    data = bytearray(frame_fcs)
    info = parse(frame_fcs)
    base = info.l3off
    data[base + 10:base + 12] = b"\x00\x00"
    total = sum(be16(data, offset) for offset in range(base, base + info.hdr_len, 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    data[base + 10:base + 12] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def charge_cells(frame_fcs, max_frame):
    info = parse(frame_fcs)
    if info.ipv:
        end = max(info.l3off + info.total, 60 + 4 * info.ntags) + 4
        return min(255, -(-end // 64))
    return min(255, -(-max_frame // 64))


# ---------------------------------------------------------------- cell bus


def to_cells(frame_fcs, err=0):
    """Cells of one frame: (data, bytes, first, last, err)."""
    cells = []
    count = max(1, -(-len(frame_fcs) // CELL_BYTES))
    for index in range(count):
        chunk = frame_fcs[index * CELL_BYTES:(index + 1) * CELL_BYTES]
        last = index == count - 1
        cells.append((int.from_bytes(chunk, "little"), len(chunk), index == 0, last, err if last else 0))
    return cells


def abort_cells(frame_fcs):
    """Cells of a frame whose port was disabled just after a full cell: a zero-byte abort cell ends it."""
    cells = [(data, size, first, False, 0) for data, size, first, _, _ in to_cells(frame_fcs)]
    return cells + [(0, 0, False, True, CERR_ABORT)]


def interleave(rng, per_port_cells, gap_rate=0.0):
    """One schedule of (port, cell) entries, with None for an idle cycle."""
    queues = {port: list(cells) for port, cells in per_port_cells.items() if cells}
    schedule = []
    while queues:
        if gap_rate and rng.random() < gap_rate:
            schedule.append(None)
            continue
        port = rng.choice(sorted(queues))
        schedule.append((port, queues[port].pop(0)))
        if not queues[port]:
            del queues[port]
    return schedule


class CellBus:
    """Drives the cell bus on the falling edge and counts cycles."""

    def __init__(self, dut, num_ports, watchdog_cycles):
        self.dut = dut
        self.num_ports = num_ports
        self.cycle = 0
        self.watchdog_cycles = watchdog_cycles

    async def start(self):
        dut = self.dut
        self.idle()
        dut.clk_en_extra.value = 0
        await fall_reset(dut.clk, dut.rst_n)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count())

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < self.watchdog_cycles, f"watchdog: {self.cycle} cycles"

    def idle(self):
        dut = self.dut
        dut.ig_cell_valid.value = 0
        dut.ig_cell_data.value = 0
        dut.ig_cell_port.value = 0
        dut.ig_cell_first.value = 0
        dut.ig_cell_last.value = 0
        dut.ig_cell_bytes.value = 0
        if hasattr(dut, "ig_cell_err"):
            dut.ig_cell_err.value = 0

    async def play(self, schedule, extra_enable=None):
        """Each entry takes one cycle; inputs change on the falling edge."""
        dut = self.dut
        for entry in schedule:
            await FallingEdge(dut.clk)
            if extra_enable is not None:
                dut.clk_en_extra.value = extra_enable()
            if entry is None:
                self.idle()
                continue
            port, (data, size, first, last, err) = entry
            dut.ig_cell_valid.value = 1
            dut.ig_cell_data.value = data
            dut.ig_cell_port.value = port
            dut.ig_cell_first.value = int(first)
            dut.ig_cell_last.value = int(last)
            dut.ig_cell_bytes.value = size
            if hasattr(dut, "ig_cell_err"):
                dut.ig_cell_err.value = err
        await FallingEdge(dut.clk)
        self.idle()

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)


def random_roce(rng, min_len=64, max_len=9216):
    """A random RoCEv2 frame with FCS whose length lies in [min_len, max_len]."""
    ntags = rng.randrange(3)
    ipv = rng.choice((4, 6))
    options = rng.randrange(11) if ipv == 4 else 0
    overhead = 14 + 4 * ntags + (20 + 4 * options if ipv == 4 else 40) + 8 + 12 + 4 + 4
    target = rng.randrange(max(min_len, overhead), max_len + 1)
    payload = target - overhead
    frame = roce_frame(rng, ntags=ntags, ipv=ipv, options=options, payload=payload)
    return with_fcs(frame), ntags

