import zlib

import pytest
from scapy.contrib.roce import BTH
from scapy.layers.l2 import Ether

from kpmodel import packets
from kpmodel.model import icrc_ok, ipv4_header_ok, parse_header


@pytest.mark.parametrize("ipv", [4, 6])
def test_icrc_matches_scapy(ipv):
    frame = packets.roce(0x123456, psn=77, payload=bytes(range(40)), ipv=ipv, ecn=2, dscp=26)
    # scapy computes its own ICRC when the field is left empty
    rebuilt = Ether(frame)
    rebuilt[BTH].icrc = None
    assert bytes(rebuilt)[-4:] == frame[-4:]


def test_icrc_known_fields_masked():
    frame = packets.roce(0x10, psn=1, payload=b"abcd")
    data = bytearray(frame)
    hdr = parse_header(frame)
    assert icrc_ok(frame, hdr)
    # ttl and udp checksum are outside the icrc
    data[14 + 8] ^= 0xFF
    data[14 + 20 + 6] ^= 0xFF
    assert icrc_ok(bytes(data), hdr)
    data[-5] ^= 1
    assert not icrc_ok(bytes(data), hdr)


@pytest.mark.parametrize("tags", [(), ((0x8100, 3, 10),), ((0x88A8, 5, 11), (0x8100, 2, 12))])
@pytest.mark.parametrize("ipv", [4, 6])
def test_parse_roce(tags, ipv):
    frame = packets.roce(0xABCDEF, psn=0x123456, opcode=0x0A, ipv=ipv, tags=tags, ecn=1, options_words=3 if ipv == 4 else 0)
    hdr = parse_header(frame)
    assert hdr.roce and hdr.qpn == 0xABCDEF and hdr.psn == 0x123456 and hdr.opcode == 0x0A
    assert hdr.l3off == 14 + 4 * len(tags) and hdr.ntags == len(tags)
    assert hdr.l3off + hdr.ip_len == len(frame)
    assert hdr.pcp == (tags[0][1] if tags else 0)
    assert hdr.ecn == 1
    assert icrc_ok(frame, hdr)
    if ipv == 4:
        assert ipv4_header_ok(frame, hdr.l3off, hdr.ihl)
        assert hdr.ihl == 8


def test_three_tags_not_ip():
    tags = ((0x8100, 0, 1), (0x8100, 0, 2), (0x8100, 0, 3))
    frame = packets.roce(5, tags=tags)
    hdr = parse_header(frame)
    assert hdr.ipv == 0 and not hdr.roce


def test_sizes():
    for length in (60, 61, 100, 1000, 9212):
        assert len(packets.roce_sized(1, length)) == length
        assert len(packets.udp_sized(length)) == length
    frame = packets.roce(1, pad_to=60)
    assert len(frame) == 60
    hdr = parse_header(frame)
    assert hdr.l3off + hdr.ip_len == 58


def test_fcs():
    frame = packets.udp_sized(100)
    assert zlib.crc32(packets.with_fcs(frame)) == 0x2144DF1C


def test_with_psn_keeps_icrc_valid():
    template = packets.roce_sized(0x000A01, 61)
    for psn in (0, 1, 0xFFFFFF):
        frame = packets.with_psn(template, 14, psn)
        hdr = parse_header(frame)
        assert hdr.psn == psn and icrc_ok(frame, hdr)
