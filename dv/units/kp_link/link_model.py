"""Reference model of the link unit: packets, free cells, queues and the expected reads."""

import re
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

CELL_BYTES = 64
FCS_BYTES = 4
PRIOS = 8


def load_fields(*names):
    """Integer localparams of the shared include files."""
    fields = {}
    include = Path(__file__).resolve().parents[3] / "rtl" / "include"
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in names:
        for match in pattern.finditer((include / name).read_text()):
            value = match.group(2).strip()
            if "'" in value:
                base = {"h": 16, "d": 10, "b": 2}[value.split("'")[1][0].lower()]
                value = int(value.split("'")[1][1:].replace("_", ""), base)
            else:
                try:
                    value = int(value)
                except ValueError:
                    continue
            fields[match.group(1)] = value
    return fields


F = load_fields("kp_params.vh", "kp_records.vh")


def put(word, lsb, width, value):
    assert 0 <= value < (1 << width), (lsb, width, value)
    return word | (value << lsb)


@dataclass
class Packet:
    port: int
    seq: int
    length: int
    admit: bool
    qprio: int
    aprio: int
    charge: int
    good: bool
    err: int = 0
    roce: int = 0
    qpn: int = 0
    gen: int = 0
    opcode: int = 0
    psn: int = 0
    cein: int = 0
    mark: int = 0
    ipv: int = 0
    l3off: int = 0
    qpchg: int = 0
    enqd: int = 0
    carve: int = 0
    cells: list = field(default_factory=list)
    freed: int = 0
    dropped: int = 0
    consumed: int = 0
    nofree: bool = False
    dec_cycle: int = None
    vd_cycle: int = None
    done_cycle: int = None
    resolved: bool = False
    unit_res_cycle: int = None
    surplus_cycle: int = None
    deq_cycle: int = None

    @property
    def ncells(self):
        return (self.length + CELL_BYTES - 1) // CELL_BYTES

    @property
    def qid(self):
        return self.port * PRIOS + self.qprio

    @property
    def rel_qid(self):
        return self.port * PRIOS + self.aprio

    @property
    def surplus(self):
        return max(self.charge - len(self.cells), 0) if self.commits else 0

    @property
    def commits(self):
        return self.admit and self.good and not self.nofree and self.err == 0

    def cell_bytes(self, index):
        return min(CELL_BYTES, self.length - CELL_BYTES * index)

    def dec_word(self):
        w = put(0, F["KP_DEC_PORT_LSB"], 2, self.port)
        w = put(w, F["KP_DEC_ADMIT"], 1, int(self.admit))
        w = put(w, F["KP_DEC_QPRIO_LSB"], 3, self.qprio)
        w = put(w, F["KP_DEC_APRIO_LSB"], 3, self.aprio)
        w = put(w, F["KP_DEC_CELLS_LSB"], 8, self.charge)
        w = put(w, F["KP_DEC_ROCE"], 1, self.roce)
        w = put(w, F["KP_DEC_QPN_LSB"], 24, self.qpn)
        w = put(w, F["KP_DEC_GEN_LSB"], 4, self.gen)
        w = put(w, F["KP_DEC_OPCODE_LSB"], 8, self.opcode)
        w = put(w, F["KP_DEC_PSN_LSB"], 24, self.psn)
        w = put(w, F["KP_DEC_CEIN"], 1, self.cein)
        w = put(w, F["KP_DEC_MARK"], 1, self.mark)
        w = put(w, F["KP_DEC_IPV_LSB"], 2, self.ipv)
        w = put(w, F["KP_DEC_L3OFF_LSB"], 5, self.l3off)
        w = put(w, F["KP_DEC_QPCHG"], 1, self.qpchg)
        w = put(w, F["KP_DEC_ENQD_LSB"], F["KP_DEPTH_W"], self.enqd)
        return put(w, F["KP_DEC_CARVE"], 1, self.carve)

    def vd_word(self):
        w = put(0, F["KP_VD_PORT_LSB"], 2, self.port)
        w = put(w, F["KP_VD_GOOD"], 1, int(self.good))
        return put(w, F["KP_VD_REASON_LSB"], 3, 0 if self.good else 1)

    def meta(self):
        w = put(0, F["KP_HM_PORT_LSB"], 2, self.port)
        w = put(w, F["KP_HM_QPRIO_LSB"], 3, self.qprio)
        w = put(w, F["KP_HM_LEN_LSB"], 14, self.length - FCS_BYTES)
        w = put(w, F["KP_HM_ROCE"], 1, self.roce)
        w = put(w, F["KP_HM_QPN_LSB"], 24, self.qpn)
        w = put(w, F["KP_HM_GEN_LSB"], 4, self.gen)
        w = put(w, F["KP_HM_OPCODE_LSB"], 8, self.opcode)
        w = put(w, F["KP_HM_PSN_LSB"], 24, self.psn)
        w = put(w, F["KP_HM_CEIN"], 1, self.cein)
        w = put(w, F["KP_HM_MARK"], 1, self.mark)
        w = put(w, F["KP_HM_CELLS_LSB"], 8, 0 if self.carve else self.charge)
        return put(w, F["KP_HM_APRIO_LSB"], 3, self.aprio)

    def reads(self):
        """Expected read records (cell, side, release tag) in walker order."""
        out = []
        for index, cell in enumerate(self.cells):
            side = put(0, F["KP_RS_FIRST"], 1, int(index == 0))
            side = put(side, F["KP_RS_LAST"], 1, int(index == len(self.cells) - 1))
            side = put(side, F["KP_RS_BYTES_LSB"], 7, self.cell_bytes(index))
            side = put(side, F["KP_RS_META_LSB"], F["KP_HM_META_W"], self.meta())
            side = put(side, F["KP_RS_IPV_LSB"], 2, self.ipv)
            side = put(side, F["KP_RS_L3OFF_LSB"], 5, self.l3off)
            side = put(side, F["KP_RS_ENQD_LSB"], F["KP_DEPTH_W"], self.enqd)
            rl = put(put(0, F["KP_RL_PORT_LSB"], 2, self.port), F["KP_RL_APRIO_LSB"], 3, self.aprio)
            rl = put(rl, F["KP_RL_CARVE"], 1, self.carve)
            out.append((cell, side, rl, self))
        return out


class LinkModel:
    """Free cells, held cells, queues and releases as the contract defines them."""

    def __init__(self, num_ports, banks, rows):
        self.num_ports = num_ports
        self.banks = banks
        self.rows = rows
        self.owner = {}
        self.held = 0
        self.ports = [deque() for _ in range(num_ports)]
        self.awaiting_unit = [deque() for _ in range(num_ports)]
        self.queues = [deque() for _ in range(num_ports * PRIOS)]
        self.rel_expected = [0] * (num_ports * PRIOS)
        self.rel0_seen = [0] * (num_ports * PRIOS)
        self.rel1_seen = [0] * (num_ports * PRIOS)
        self.rel_ops_expected = []
        self.unch_expected = []
        self.committed = 0
        self.rolled = 0

    def cell_index(self, bank, row):
        return (bank << (self.rows.bit_length() - 1)) | row

    def split(self, cell):
        shift = self.rows.bit_length() - 1
        return cell >> shift, cell & (self.rows - 1)

    # events
    def allocate(self, pkt, cell):
        assert cell not in self.owner, f"cell {cell:#x} allocated twice"
        bank, row = self.split(cell)
        assert bank < self.banks and row < self.rows, f"cell {cell:#x} out of range"
        self.owner[cell] = pkt
        pkt.cells.append(cell)
        if not (pkt.dec_cycle is not None and pkt.admit):
            self.held += 1

    def decision(self, pkt, cycle):
        pkt.dec_cycle = cycle
        if pkt.admit:
            self.held -= len(pkt.cells) - pkt.freed

    def free(self, cell, by_rollback):
        assert cell in self.owner, f"cell {cell:#x} freed but not allocated"
        pkt = self.owner.pop(cell)
        if by_rollback:
            assert not pkt.commits, f"rollback freed cell {cell:#x} of a committed packet"
            assert pkt.resolved, "rollback before the packet was resolved"
            self.held -= 1
        else:
            assert pkt.commits, f"read freed cell {cell:#x} of a packet that did not commit"
        pkt.freed += 1
        return pkt

    def resolve(self):
        """Resolve finished packets in per-port order, as the unit pairs them."""
        for port in range(self.num_ports):
            pending = self.ports[port]
            while pending:
                pkt = pending[0]
                if pkt.dec_cycle is None or pkt.vd_cycle is None or pkt.done_cycle is None:
                    break
                pending.popleft()
                pkt.resolved = True
                self.awaiting_unit[port].append(pkt)
                written = len(pkt.cells)
                if pkt.commits:
                    assert written == pkt.ncells
                    self.queues[pkt.qid].append(pkt)
                    self.rel_expected[pkt.rel_qid] += max(pkt.charge - written, 0)
                    if pkt.charge > written:
                        self.rel_ops_expected.append((pkt.rel_qid, pkt.charge - written, pkt.carve))
                    self.committed += 1
                else:
                    if pkt.admit:
                        self.rel_expected[pkt.rel_qid] += pkt.charge
                        self.rel_ops_expected.append((pkt.rel_qid, pkt.charge, pkt.carve))
                        if pkt.qpchg and not pkt.carve:
                            self.unch_expected.append((pkt.qpn, pkt.gen, pkt.charge))
                    self.rolled += 1

    def unit_resolved(self, port):
        """The unit resolved the port's next packet: a rolled-back admitted packet holds its
        cells again until they are freed."""
        assert self.awaiting_unit[port], f"the unit resolved a packet of port {port} too early"
        pkt = self.awaiting_unit[port].popleft()
        if pkt.admit and not pkt.commits:
            self.held += len(pkt.cells) - pkt.freed
        return pkt

    def unch_word(self, item):
        qpn, gen, cells = item
        w = put(0, F["KP_UN_QPN_LSB"], 24, qpn)
        w = put(w, F["KP_UN_GEN_LSB"], 4, gen)
        return put(w, F["KP_UN_CELLS_LSB"], 8, cells)
