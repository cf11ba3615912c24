import struct
import zlib
from functools import lru_cache

from scapy.layers.inet import IP, UDP, TCP, IPOption_NOP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

ROCE_PORT = 4791
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8

OP_RC_SEND_ONLY = 0x04
OP_RC_WRITE_ONLY = 0x0A
OP_RC_READ_REQUEST = 0x0C
OP_RC_READ_FIRST = 0x0D
OP_RC_READ_MIDDLE = 0x0E
OP_RC_READ_LAST = 0x0F
OP_RC_READ_ONLY = 0x10
OP_RC_ACK = 0x11
OP_UD_SEND_ONLY = 0x64

SRC_MAC = "02:00:00:00:00:01"
DST_MAC = "02:00:00:00:00:02"


@lru_cache(maxsize=None)
def _ramp_period(start, step):
    return bytes((start + step * i) & 0xFF for i in range(256))


def ramp(start, step, length):
    """Bytes (start + step * i) & 0xFF for i from 0 to length - 1."""
    if length <= 0:
        return b""
    period = _ramp_period(start & 0xFF, step & 0xFF)
    return (period * (length // 256 + 1))[:length]


def _tags_key(tags):
    return tuple(tuple(tag) for tag in tags)


@lru_cache(maxsize=None)
def _roce_header_len(ipv, tags, options_words):
    # the header length does not depend on the QPN, PSN, opcode or IP field values
    return len(roce(0, ipv=ipv, tags=tags, options_words=options_words))


@lru_cache(maxsize=None)
def _udp_header_len(ipv, tags):
    return len(udp_ip(ipv=ipv, tags=tags))


def fcs(frame):
    return zlib.crc32(frame).to_bytes(4, "little")


def with_fcs(frame):
    return bytes(frame) + fcs(frame)


def bth(opcode, qpn, psn, pkey=0xFFFF, byte4=0):
    return struct.pack(">BBHB", opcode, 0, pkey, byte4) + (qpn & 0xFFFFFF).to_bytes(3, "big") + \
        b"\x00" + (psn & 0xFFFFFF).to_bytes(3, "big")


def icrc(l3):
    """ICRC over an L3 packet whose last four bytes are the ICRC field."""
    data = bytearray(l3[:-4])
    version = data[0] >> 4
    if version == 4:
        ihl = (data[0] & 0xF) * 4
        data[1] = 0xFF
        data[8] = 0xFF
        data[10] = 0xFF
        data[11] = 0xFF
        udp = ihl
    else:
        data[0] |= 0x0F
        data[1] = 0xFF
        data[2] = 0xFF
        data[3] = 0xFF
        data[7] = 0xFF
        udp = 40
    data[udp + 6] = 0xFF
    data[udp + 7] = 0xFF
    data[udp + 8 + 4] = 0xFF
    return zlib.crc32(b"\xff" * 8 + bytes(data)).to_bytes(4, "little")


def l2_header(tags, ethertype):
    """tags: list of (tpid, pcp, vid), outer first."""
    if not tags:
        return Ether(src=SRC_MAC, dst=DST_MAC, type=ethertype)
    eth = Ether(src=SRC_MAC, dst=DST_MAC, type=tags[0][0])
    pkt = eth
    for index, (_tpid, pcp, vid) in enumerate(tags):
        inner_type = tags[index + 1][0] if index + 1 < len(tags) else ethertype
        pkt = pkt / Dot1Q(prio=pcp, vlan=vid, type=inner_type)
    return pkt


def ip_layer(ipv, ecn, dscp, options_words=0, proto=17, flags=0, frag=0):
    tos = (dscp << 2) | ecn
    if ipv == 4:
        layer = IP(src="10.0.0.1", dst="10.0.0.2", tos=tos, ttl=64, proto=proto, flags=flags, frag=frag, id=0x1234)
        if options_words:
            layer.options = [IPOption_NOP()] * (4 * options_words)
        return layer
    return IPv6(src="fd00::1", dst="fd00::2", tc=tos, fl=0x12345, hlim=64, nh=proto)


def roce(qpn, psn=0, opcode=OP_RC_SEND_ONLY, payload=b"", ipv=4, tags=(), ecn=0, dscp=0, options_words=0,
         pad_to=0, bad_icrc=False, sport=0xC000):
    """RoCEv2 frame without FCS, with a correct ICRC unless bad_icrc."""
    ethertype = 0x0800 if ipv == 4 else 0x86DD
    l3 = ip_layer(ipv, ecn, dscp, options_words) / UDP(sport=sport, dport=ROCE_PORT) / \
        Raw(bth(opcode, qpn, psn) + bytes(payload) + b"\x00" * 4)
    l3_bytes = bytes(l3)
    crc = icrc(l3_bytes)
    if bad_icrc:
        crc = bytes([crc[0] ^ 0x01]) + crc[1:]
    # The ICRC masks both checksums, so the packet is built once and only the UDP checksum is made again
    # over the ICRC put in.
    frame = _l2_bytes(_tags_key(tags), ethertype) + with_udp_checksum(l3_bytes[:-4] + crc)
    return pad(frame, pad_to)


@lru_cache(maxsize=None)
def _l2_bytes(tags, ethertype):
    return bytes(l2_header(list(tags), ethertype))


def with_udp_checksum(l3):
    """Copy of an IP packet that carries UDP with its UDP checksum computed again, 0 sent as 0xFFFF."""
    data = bytearray(l3)
    if data[0] >> 4 == 4:
        udp = (data[0] & 0xF) * 4
        length = len(data) - udp
        pseudo = bytes(data[12:20]) + struct.pack(">HH", 17, length)
    else:
        udp = 40
        length = len(data) - udp
        pseudo = bytes(data[8:40]) + struct.pack(">IxxxB", length, 17)
    data[udp + 6:udp + 8] = b"\x00\x00"
    words = pseudo + bytes(data[udp:]) + b"\x00" * (length & 1)
    total = sum(struct.unpack(f">{len(words) // 2}H", words))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    data[udp + 6:udp + 8] = ((~total & 0xFFFF) or 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def udp_ip(payload=b"", ipv=4, tags=(), ecn=0, dscp=0, dport=5000, options_words=0, pad_to=0):
    """Non-RoCE UDP over IP."""
    ethertype = 0x0800 if ipv == 4 else 0x86DD
    pkt = l2_header(list(tags), ethertype) / ip_layer(ipv, ecn, dscp, options_words) / \
        UDP(sport=1234, dport=dport) / Raw(bytes(payload))
    return pad(bytes(pkt), pad_to)


def tcp_ip(payload=b"", ipv=4, tags=(), ecn=0, pad_to=0):
    ethertype = 0x0800 if ipv == 4 else 0x86DD
    pkt = l2_header(list(tags), ethertype) / ip_layer(ipv, ecn, 0, proto=6) / TCP(sport=1, dport=2) / \
        Raw(bytes(payload))
    return pad(bytes(pkt), pad_to)


def raw_l2(length, ethertype=0x88B5, tags=(), seed=0):
    """A non-IP frame of length bytes without FCS."""
    header = bytes(l2_header(list(tags), ethertype))
    body = ramp(seed, 7, length - len(header))
    return (header + body)[:length]


def pad(frame, pad_to):
    if len(frame) < pad_to:
        return frame + b"\x00" * (pad_to - len(frame))
    return frame


def roce_sized(qpn, frame_len, psn=0, ipv=4, tags=(), ecn=0, dscp=0, options_words=0, bad_icrc=False,
               opcode=OP_RC_SEND_ONLY):
    """RoCEv2 frame of exactly frame_len bytes without FCS, padded when the minimum is larger."""
    extra = frame_len - _roce_header_len(ipv, _tags_key(tags), options_words)
    payload = ramp(psn, 1, extra)
    return roce(qpn, psn=psn, opcode=opcode, payload=payload, ipv=ipv, tags=tags, ecn=ecn, dscp=dscp,
                options_words=options_words, pad_to=frame_len, bad_icrc=bad_icrc)


def udp_sized(frame_len, ipv=4, tags=(), ecn=0, dscp=0, seed=0):
    extra = frame_len - _udp_header_len(ipv, _tags_key(tags))
    payload = ramp(seed, 3, extra)
    return udp_ip(payload, ipv=ipv, tags=tags, ecn=ecn, dscp=dscp, pad_to=frame_len)


def corrupt_ipv4_checksum(frame, l3off):
    data = bytearray(frame)
    data[l3off + 10] ^= 0x5A
    return bytes(data)


def set_ip_length(frame, l3off, delta):
    """Copy of an IPv4 frame with its total length moved by delta and the header checksum made valid again."""
    data = bytearray(frame)
    total = int.from_bytes(data[l3off + 2:l3off + 4], "big") + delta
    data[l3off + 2:l3off + 4] = total.to_bytes(2, "big")
    data[l3off + 10:l3off + 12] = b"\x00\x00"
    header = bytes(data[l3off:l3off + 20])
    checksum = sum((header[i] << 8) | header[i + 1] for i in range(0, 20, 2))
    while checksum >> 16:
        checksum = (checksum & 0xFFFF) + (checksum >> 16)
    data[l3off + 10:l3off + 12] = (~checksum & 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def parse_pfc(frame):
    """Destination, source, class-enable vector and the eight pause times of a PFC frame."""
    pkt = Ether(frame)
    body = bytes(pkt.payload)
    opcode, enables = struct.unpack(">HH", body[0:4])
    times = struct.unpack(">8H", body[4:20])
    return {"dst": pkt.dst, "src": pkt.src, "type": pkt.type, "opcode": opcode, "enables": enables,
            "times": times, "tail": body[20:]}


def with_psn(frame, l3off, psn):
    """Copy of a RoCEv2 frame with another PSN and its ICRC recomputed."""
    data = bytearray(frame)
    version = data[l3off] >> 4
    udp = l3off + ((data[l3off] & 0xF) * 4 if version == 4 else 40)
    ip_len = int.from_bytes(data[l3off + 2:l3off + 4], "big") if version == 4 else \
        40 + int.from_bytes(data[l3off + 4:l3off + 6], "big")
    data[udp + 8 + 9:udp + 8 + 12] = (psn & 0xFFFFFF).to_bytes(3, "big")
    end = l3off + ip_len
    data[end - 4:end] = icrc(bytes(data[l3off:end]))
    return bytes(data)
