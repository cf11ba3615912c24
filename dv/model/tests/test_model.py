from scapy.layers.inet import IP
from scapy.layers.l2 import Ether

from kpmodel import KpModel, packets, qp_data, regs
from kpmodel.model import ceil_div


def model_with_qp(qpn=0x1001, shared=8000, alpha=3):
    model = KpModel(1)
    model.write(regs.SHARED_POOL, shared)
    model.write(regs.queue_reg(0, 0, regs.Q_ALPHA), alpha)
    model.write(regs.COMMIT, 1)
    model.write(regs.QP_INDEX, qpn & 0xFFF)
    data = qp_data(qpn)
    model.write(regs.QP_DATA_LO, data & 0xFFFFFFFF)
    model.write(regs.QP_DATA_HI, data >> 32)
    model.write(regs.QP_CMD, regs.QP_CMD_WRITE)
    model.write(regs.CTRL, 0x101)
    return model


def test_forward_and_credit():
    model = model_with_qp()
    frame = packets.roce_sized(0x1001, 1000, psn=9)
    out = model.receive(0, packets.with_fcs(frame))
    assert out.forwarded and out.data == frame
    assert out.meta.cells == ceil_div(1004, 64) and out.meta.gen == 1 and out.meta.psn == 9
    assert model.qp(0x1001).occ == out.meta.cells
    model.delivered(out.meta, out.cells_used)
    assert model.charged_total == 0
    model.credit_return(0x1001, 1, out.meta.cells)
    assert model.qp(0x1001).occ == 0


def test_errors():
    model = model_with_qp()
    good = packets.roce_sized(0x1001, 200)
    assert model.receive(0, packets.with_fcs(good), fcs_error=True).reason == "fcs"
    assert model.receive(0, packets.with_fcs(good[:-1])).reason == "length"
    assert model.receive(0, packets.with_fcs(packets.roce_sized(0x1001, 200, bad_icrc=True))).reason == "icrc"
    assert model.receive(0, packets.with_fcs(packets.corrupt_ipv4_checksum(good, 14))).reason == "ipcsum"
    assert model.receive(0, packets.with_fcs(packets.roce_sized(0x2001, 200))).reason == "unknown_qp"
    assert model.receive(0, b"\x00" * 63).reason == "runt"
    assert model.receive(0, packets.with_fcs(packets.udp_sized(9300))).reason == "oversize"
    stats = model.port_stats[0]
    assert stats["DROP_FCS"] == 1 and stats["DROP_LENGTH"] == 1 and stats["DROP_ICRC"] == 1
    assert stats["DROP_IPCSUM"] == 1 and stats["DROP_UNKNOWN_QP"] == 1 and stats["DROP_RUNT"] == 1
    assert stats["DROP_OVERSIZE"] == 1
    assert model.charged_total == 0 and model.qp(0x1001).occ == 0


def test_padding():
    model = model_with_qp()
    tagged = packets.udp_ip(b"\x00" * 12, tags=((0x8100, 0, 5),), pad_to=60)
    out = model.receive(0, packets.with_fcs(tagged))
    assert out.forwarded and out.meta.cells == 2 and out.cells_used == 1
    assert model.charged_total == 1
    untagged_long = packets.udp_ip(b"\x00" * 12, pad_to=62)
    assert model.receive(0, packets.with_fcs(untagged_long)).reason == "length"


def test_ce_rewrite_checksum():
    model = model_with_qp()
    model.write(regs.queue_reg(0, 0, regs.Q_ECN_MIN), 0)
    model.write(regs.queue_reg(0, 0, regs.Q_ECN_MAX), 0)
    model.write(regs.COMMIT, 1)
    model.receive(0, packets.with_fcs(packets.udp_sized(500)))
    out = model.receive(0, packets.with_fcs(packets.udp_sized(500, ecn=2)))
    assert out.meta.mark
    pkt = Ether(out.data)
    assert pkt[IP].tos & 3 == 3
    check = pkt[IP].chksum
    del pkt[IP].chksum
    assert Ether(bytes(pkt))[IP].chksum == check


def test_lfsr_sequence():
    model = KpModel(1)
    state = model.ports[0].lfsr
    assert state == 0xACE1
    seen = set()
    for _ in range(65535):
        seen.add(state)
        state = (state >> 1) ^ (0xB400 if state & 1 else 0)
    assert len(seen) == 65535
