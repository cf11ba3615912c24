import copy
import zlib
from contextlib import contextmanager
from dataclasses import dataclass, field

from . import pfcrx, regs, telem

NUM_CELLS = 16384
CAP_MARGIN = 256
# A frame is decided once its second cell is in, so its first two cells count as held in its own check. Later
# cells written before the check depend on the buffer's write FIFO and the header queue, and are not modelled.
DECISION_WRITTEN = 2
# decisions of several ports may be asked out of cycle order, so a failed frame is kept a while longer
HELD_KEEP = 4096
CELL_BYTES = 64
QP_ENTRIES = 4096
LFSR_SEED = 0xACE1
LFSR_POLY = 0xB400
OCC_MAX = 32767
CNP_FIFO_DEPTH = 4

TPIDS = (0x8100, 0x88A8)
ECN_CE = 3
# RC RDMA READ response First, Middle, Last and Only
READ_RESPONSE_OPCODES = range(0x0D, 0x11)

# verdict reasons
OK = "ok"
ABORT = "abort"
FCS = "fcs"
OVERSIZE = "oversize"
LENGTH = "length"
IPCSUM = "ipcsum"
ICRC = "icrc"
RUNT = "runt"
SYNC = "sync"
DISABLED = "disabled"
UNKNOWN_QP = "unknown_qp"
PFC_ACTED = "pfc"
CTRL_CONSUMED = "ctrl"

# control frame rows and their counters
CONTROL_COUNTERS = {
    pfcrx.RUNT: (RUNT, "DROP_RUNT"),
    pfcrx.FCS: (FCS, "DROP_FCS"),
    pfcrx.ACTED: (PFC_ACTED, "PFC_RX_FRAMES"),
    pfcrx.CONSUMED: (CTRL_CONSUMED, "CTRL_DISCARD"),
}

VERDICT_COUNTERS = {
    FCS: "DROP_FCS",
    OVERSIZE: "DROP_OVERSIZE",
    LENGTH: "DROP_LENGTH",
    IPCSUM: "DROP_IPCSUM",
    ICRC: "DROP_ICRC",
}


def ceil_div(a, b):
    return -(-a // b)


@dataclass
class Header:
    ntags: int = 0
    pcp: int = 0
    l3off: int = 14
    ipv: int = 0
    ihl: int = 0
    ip_len: int = 0
    ecn: int = 0
    dscp: int = 0
    roce: bool = False
    opcode: int = 0
    qpn: int = 0
    psn: int = 0


@dataclass
class Meta:
    port: int
    qprio: int
    length: int
    roce: bool
    qpn: int
    gen: int
    opcode: int
    psn: int
    cein: bool
    mark: bool
    cells: int
    aprio: int
    ecc: bool = False
    # whether a packet carries the trailer depends on when TELEM.EN is sampled, so it is checked on its own
    telem: bool = field(default=False, compare=False)
    # not in the metadata, which shows a carved packet by its charged cells of 0
    carved: bool = field(default=False, compare=False)

    def pack_first(self):
        return (self.port | (self.qprio << 2) | (self.length << 5) | (int(self.roce) << 19) |
                (self.qpn << 20) | (self.gen << 44) | (self.opcode << 48) | (self.psn << 56) |
                (int(self.cein) << 80) | (int(self.mark) << 81) | (self.cells << 82) | (self.aprio << 90) |
                (int(self.telem) << telem.TUSER_BIT))

    @classmethod
    def unpack(cls, first, last):
        return cls(port=first & 3, qprio=(first >> 2) & 7, length=(first >> 5) & 0x3FFF,
                   roce=bool((first >> 19) & 1), qpn=(first >> 20) & 0xFFFFFF, gen=(first >> 44) & 0xF,
                   opcode=(first >> 48) & 0xFF, psn=(first >> 56) & 0xFFFFFF, cein=bool((first >> 80) & 1),
                   mark=bool((first >> 81) & 1), cells=(first >> 82) & 0xFF, aprio=(first >> 90) & 7,
                   ecc=bool((last >> 95) & 1), telem=bool((first >> telem.TUSER_BIT) & 1))


@dataclass
class Outcome:
    """What the model expects of one received frame."""
    admitted: bool
    reason: str
    meta: Meta = None
    data: bytes = b""
    cnp: bool = False
    cells_used: int = 0
    control: pfcrx.ControlClass = None
    # occupancy of the accounting queue before the frame's charge, as the model has it at admission
    enq_depth: int = 0
    carved: bool = False
    # cells charged at admission, which the metadata of a carved packet does not show
    charge: int = 0

    @property
    def forwarded(self):
        return self.admitted and self.reason == OK


@dataclass
class HeldFrame:
    decided: int
    verdict: int
    charge: int
    written: int


@dataclass
class QpEntry:
    valid: bool = False
    tag: int = 0
    gen: int = 0
    ovr_en: bool = False
    ovr_prio: int = 0
    limit: int = 0
    occ: int = 0
    cnp_recent: bool = False
    cnp_time: int = 0

    def pack(self):
        return (int(self.valid) | (self.tag << 1) | (self.gen << 13) | (int(self.ovr_en) << 17) |
                (self.ovr_prio << 18) | (self.limit << 21) | (self.occ << 35) | (int(self.cnp_recent) << 50) |
                (self.cnp_time << 51))

    @classmethod
    def unpack(cls, value):
        return cls(valid=bool(value & 1), tag=(value >> 1) & 0xFFF, gen=(value >> 13) & 0xF,
                   ovr_en=bool((value >> 17) & 1), ovr_prio=(value >> 18) & 7, limit=(value >> 21) & 0x3FFF,
                   occ=(value >> 35) & 0x7FFF, cnp_recent=bool((value >> 50) & 1), cnp_time=(value >> 51) & 0x1FFF)


def qp_data(qpn, valid=True, ovr_en=False, ovr_prio=0, limit=0):
    """QP_DATA value that installs qpn."""
    return QpEntry(valid=valid, tag=(qpn >> 12) & 0xFFF, ovr_en=ovr_en, ovr_prio=ovr_prio, limit=limit).pack()


def parse_header(frame):
    """Classification of the first 128 bytes of a frame without FCS."""
    head = frame[:128]
    hdr = Header()

    def byte(offset):
        return head[offset] if offset < len(head) else 0

    def word(offset):
        return (byte(offset) << 8) | byte(offset + 1)

    offset = 12
    ethertype = word(offset)
    while ethertype in TPIDS and hdr.ntags < 2:
        if hdr.ntags == 0:
            hdr.pcp = byte(offset + 2) >> 5
        hdr.ntags += 1
        offset += 4
        ethertype = word(offset)
    hdr.l3off = offset + 2
    if ethertype in TPIDS:
        return hdr
    l3 = hdr.l3off
    if ethertype == 0x0800 and (byte(l3) & 0xF) >= 5:
        hdr.ipv = 4
        hdr.ihl = byte(l3) & 0xF
        tos = byte(l3 + 1)
        hdr.ecn = tos & 3
        hdr.dscp = tos >> 2
        hdr.ip_len = word(l3 + 2)
        flags_frag = word(l3 + 6)
        fragment = (flags_frag & 0x2000) or (flags_frag & 0x1FFF)
        udp = l3 + hdr.ihl * 4
        udp_proto = byte(l3 + 9) == 17 and not fragment
    elif ethertype == 0x86DD:
        hdr.ipv = 6
        tc = ((byte(l3) & 0xF) << 4) | (byte(l3 + 1) >> 4)
        hdr.ecn = tc & 3
        hdr.dscp = tc >> 2
        hdr.ip_len = 40 + word(l3 + 4)
        udp = l3 + 40
        udp_proto = byte(l3 + 6) == 17
    else:
        return hdr
    if udp_proto and word(udp + 2) == 4791:
        hdr.roce = True
        bth = udp + 8
        hdr.opcode = byte(bth)
        hdr.qpn = (byte(bth + 5) << 16) | (byte(bth + 6) << 8) | byte(bth + 7)
        hdr.psn = (byte(bth + 9) << 16) | (byte(bth + 10) << 8) | byte(bth + 11)
    return hdr


def ipv4_header_ok(frame, l3off, ihl):
    header = frame[l3off:l3off + ihl * 4]
    if len(header) < ihl * 4:
        return False
    total = sum((header[i] << 8) | header[i + 1] for i in range(0, len(header), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


def icrc_ok(frame, hdr):
    start = hdr.l3off
    end = hdr.l3off + hdr.ip_len
    if end > len(frame) or hdr.ip_len < 4:
        return False
    data = bytearray(frame[start:end - 4])
    if hdr.ipv == 4:
        udp = hdr.ihl * 4
        for offset in (1, 8, 10, 11):
            data[offset] = 0xFF
    else:
        udp = 40
        data[0] |= 0x0F
        for offset in (1, 2, 3, 7):
            data[offset] = 0xFF
    for offset in (udp + 6, udp + 7, udp + 8 + 4):
        if offset < len(data):
            data[offset] = 0xFF
    crc = zlib.crc32(b"\xff" * 8 + bytes(data))
    return crc.to_bytes(4, "little") == bytes(frame[end - 4:end])


def ce_rewrite(frame, hdr):
    data = bytearray(frame)
    l3 = hdr.l3off
    if hdr.ipv == 4:
        old = (data[l3] << 8) | data[l3 + 1]
        data[l3 + 1] |= ECN_CE
        new = (data[l3] << 8) | data[l3 + 1]
        checksum = (data[l3 + 10] << 8) | data[l3 + 11]
        total = (~checksum & 0xFFFF) + (~old & 0xFFFF) + new
        while total >> 16:
            total = (total & 0xFFFF) + (total >> 16)
        checksum = ~total & 0xFFFF
        data[l3 + 10] = checksum >> 8
        data[l3 + 11] = checksum & 0xFF
    else:
        data[l3 + 1] |= ECN_CE << 4
    return bytes(data)


def read_response(hdr):
    return hdr.roce and hdr.opcode in READ_RESPONSE_OPCODES


@dataclass
class Queue:
    floor_used: int = 0
    shared_used: int = 0
    hdrm_used: int = 0
    carve_used: int = 0
    xoff: bool = False
    drop_mode: bool = False
    port: int = 0
    prio: int = 0

    @property
    def pfc_occupancy(self):
        return self.floor_used + self.shared_used + self.hdrm_used

    @property
    def occupancy(self):
        return self.pfc_occupancy + self.carve_used


@dataclass
class PortState:
    enabled: bool = False
    lfsr: int = LFSR_SEED
    in_frame: bool = False


class KpModel:
    def __init__(self, num_ports=1):
        self.num_ports = num_ports
        self.reset()

    # state
    def reset(self):
        self.regs = regs.reset_values(self.num_ports)
        self.active = {}
        for addr in self._shadowed_addrs():
            self.active[addr] = self.regs[addr]
        self.qps = [QpEntry() for _ in range(QP_ENTRIES)]
        self.queues = [Queue(port=qid // 8, prio=qid % 8) for qid in range(8 * self.num_ports)]
        self.pfc_listener = getattr(self, "pfc_listener", None)
        self.hdrm_port_used = [0] * self.num_ports
        self.carve_port_used = [0] * self.num_ports
        self.ports = [PortState(lfsr=LFSR_SEED ^ p) for p in range(self.num_ports)]
        for index, port in enumerate(self.ports):
            port.lfsr = LFSR_SEED ^ index
        self.port_stats = [dict.fromkeys(regs.PORT_STATS, 0) for _ in range(self.num_ports)]
        self.global_stats = dict.fromkeys(regs.GLOBAL_STATS, 0)
        self.drop_stats = [dict.fromkeys(regs.DROP_REASONS, 0) for _ in range(8 * self.num_ports)]
        self.int_status = 0
        self.charged_total = 0
        self.buffered = 0
        self.cnp_requests = []
        self.held_frames = []
        self.pfc_rx_pause = [0] * self.num_ports
        self.telem = telem.Telemetry(self.num_ports)

    def _shadowed_addrs(self):
        addrs = [regs.SHARED_POOL, regs.QP_ECN_MIN, regs.QP_ECN_MAX, regs.QP_ECN_SLOPE]
        for port in range(self.num_ports):
            addrs.append(regs.port_reg(port, regs.P_HEADROOM))
            addrs.append(regs.port_reg(port, regs.P_CARVE))
            for prio in range(8):
                for offset in regs.QUEUE_WRITE_MASKS:
                    addrs.append(regs.queue_reg(port, prio, offset))
        return addrs

    def cfg(self, addr):
        """Value in effect: the active copy of a shadowed register, else the register."""
        return self.active.get(addr, self.regs.get(addr, 0))

    @property
    def shared_total(self):
        return sum(queue.shared_used for queue in self.queues)

    def status_register(self, addr):
        """Expected value of a register that reads a counter of the pools, or None."""
        if addr == regs.CHARGED:
            return self.charged_total
        if addr == regs.SHARED_USED:
            return self.shared_total
        for port in range(self.num_ports):
            if addr == regs.port_reg(port, regs.P_CARVE_USED):
                return self.carve_port_used[port]
        return None

    def port_cfg(self, port, offset):
        return self.cfg(regs.port_reg(port, offset))

    def queue_cfg(self, port, prio, offset):
        return self.cfg(regs.queue_reg(port, prio, offset))

    def below_xon(self, port, prio, occupancy):
        """The occupancy part of the XOFF leave condition, which an empty queue always meets."""
        floor = self.queue_cfg(port, prio, regs.Q_FLOOR)
        return occupancy == 0 or occupancy < floor + self.queue_cfg(port, prio, regs.Q_XON)

    def threshold_set(self, port, prio, shadow=False):
        """The queue's threshold set by name, active or as written to the shadow."""
        source = self.regs if shadow else self.active
        return {name: source[addr] for name, addr in regs.threshold_addrs(port, prio).items()}

    @contextmanager
    def threshold_override(self, port, prio, values):
        """Decisions inside read these values of the queue's set, by name, in place of the active ones."""
        addrs = regs.threshold_addrs(port, prio)
        saved = {addrs[name]: self.active[addrs[name]] for name in values}
        for name, value in values.items():
            self.active[addrs[name]] = value
        try:
            yield
        finally:
            self.active.update(saved)

    def copy(self):
        """An independent copy of the whole state, without the PFC listener."""
        # the QP entries hold plain values, and building them anew is far quicker than a deep copy
        listener, self.pfc_listener = self.pfc_listener, None
        qps, self.qps = self.qps, []
        try:
            clone = copy.deepcopy(self)
        finally:
            self.pfc_listener = listener
            self.qps = qps
        clone.qps = [QpEntry(**vars(entry)) for entry in qps]
        return clone

    # registers
    def write_mask(self, addr):
        if addr in regs.WRITE_MASKS:
            return regs.WRITE_MASKS[addr]
        if addr == regs.INT_STATUS or addr == regs.COMMIT or addr == regs.QP_CMD:
            return 0xFFFFFFFF
        if regs.DRR_QUANTUM <= addr < regs.DRR_QUANTUM + 32:
            return 0xFFFF
        for port in range(self.num_ports):
            base = regs.port_reg(port, 0)
            offset = addr - base
            if offset in regs.PORT_WRITE_MASKS:
                return regs.PORT_WRITE_MASKS[offset]
            if regs.P_DSCP_MAP <= offset < regs.P_DSCP_MAP + 32:
                return 0xFFFFFF
            if regs.Q_BASE <= offset < regs.Q_BASE + 8 * regs.Q_STRIDE:
                inner = (offset - regs.Q_BASE) % regs.Q_STRIDE
                if inner in regs.QUEUE_WRITE_MASKS:
                    return regs.QUEUE_WRITE_MASKS[inner]
        return None

    def write(self, addr, value):
        addr &= 0xFFFC
        if addr == regs.COMMIT:
            if value & 1:
                for shadow in self.active:
                    self.active[shadow] = self.regs[shadow]
            return
        if addr == regs.INT_STATUS:
            self.int_status &= ~value
            return
        if addr == regs.QP_CMD:
            self._qp_command(value & 3)
            return
        for port in range(self.num_ports):
            if addr == regs.port_reg(port, regs.P_PFC_RX_STUCK):
                self.regs[addr] &= ~value & 0xFF
                return
        mask = self.write_mask(addr)
        if mask is None:
            return
        stored = value & mask
        if any(addr == regs.port_reg(port, regs.P_MAX_FRAME) for port in range(self.num_ports)):
            stored = min(max(stored, 64), 16320)
        if any(addr == regs.port_reg(port, regs.P_PFC_RX_RATE) for port in range(self.num_ports)):
            stored = max(stored, 1)
        self.regs[addr] = stored
        for port in range(self.num_ports):
            if addr == regs.port_reg(port, regs.P_CFG):
                for prio in range(8):
                    if not (value >> (8 + prio)) & 1:
                        self._set_xoff(self.queues[8 * port + prio], False)
        if addr == regs.CTRL:
            for port in range(self.num_ports):
                enabled = bool((value >> port) & 1)
                self.ports[port].enabled = enabled

    def _qp_command(self, command):
        index = self.regs[regs.QP_INDEX]
        if command == regs.QP_CMD_READ:
            value = self.qps[index].pack()
            self.regs[regs.QP_DATA_LO] = value & 0xFFFFFFFF
            self.regs[regs.QP_DATA_HI] = value >> 32
        elif command == regs.QP_CMD_WRITE:
            data = QpEntry.unpack(self.regs[regs.QP_DATA_LO] | (self.regs[regs.QP_DATA_HI] << 32))
            entry = self.qps[index]
            install = data.valid and (not entry.valid or entry.tag != data.tag)
            entry.valid = data.valid
            entry.tag = data.tag
            entry.ovr_en = data.ovr_en
            entry.ovr_prio = data.ovr_prio
            entry.limit = data.limit
            if install:
                entry.gen = (entry.gen + 1) & 0xF
                entry.occ = 0
                entry.cnp_recent = False
                entry.cnp_time = 0

    def qp(self, qpn):
        """The entry of a known QP, else None."""
        entry = self.qps[qpn & 0xFFF]
        if entry.valid and entry.tag == (qpn >> 12) & 0xFFF:
            return entry
        return None

    # receive path
    def receive(self, port, frame, fcs_error=False, now_us=0, in_progress=False, aborted=False, cycle=None,
                verdict_cycle=None):
        """One frame with its FCS. in_progress marks a frame whose start the block did not see, aborted one
        that the port's disable ends after its headers, so that it is admitted and then rolled back.

        cycle is the cycle of the frame's admission decision and verdict_cycle that of its verdict. With them
        the cap counts held cells by the cycle; without them no cell is held."""
        state = self.ports[port]
        stats = self.port_stats[port]
        if in_progress:
            stats["DISCARD_SYNC"] += 1
            return Outcome(False, SYNC)
        control = pfcrx.classify(frame, fcs_error, self.port_mac(port))
        if control.control:
            return self._control(port, control)
        if not state.enabled:
            return Outcome(False, DISABLED)
        stats["RX_FRAMES"] += 1
        wire_len = len(frame)
        max_frame = self.port_cfg(port, regs.P_MAX_FRAME)
        if wire_len < 64:
            stats["DROP_RUNT"] += 1
            return Outcome(False, RUNT)
        oversize = wire_len > max_frame
        data = bytes(frame[:min(wire_len, max_frame)])
        body = bytes(frame[:wire_len - 4])
        hdr = parse_header(data)

        # charge
        if hdr.ipv:
            cells = ceil_div(max(hdr.l3off + hdr.ip_len, 60 + 4 * hdr.ntags) + 4, CELL_BYTES)
        else:
            cells = ceil_div(max_frame, CELL_BYTES)
        cells_used = ceil_div(len(data), CELL_BYTES)

        # received priority
        cfg = self.port_cfg(port, regs.P_CFG)
        if hdr.roce:
            if cfg & 1:
                dscp_word = self.port_cfg(port, regs.P_DSCP_MAP + 4 * (hdr.dscp >> 3))
                aprio = (dscp_word >> (3 * (hdr.dscp & 7))) & 7
            else:
                aprio = (self.port_cfg(port, regs.P_PCP_MAP) >> (3 * hdr.pcp)) & 7
        else:
            aprio = (cfg >> 1) & 7

        outcome = self._admit(port, hdr, aprio, cells, now_us, cycle)
        outcome.cells_used = cells_used
        if outcome.meta is not None:
            outcome.meta.length = len(body)

        # verdict
        reason = ABORT if aborted else self._verdict(hdr, body, wire_len, fcs_error, oversize)
        if reason in (FCS, OVERSIZE):
            stats[VERDICT_COUNTERS[reason]] += 1
        if not outcome.admitted:
            return outcome
        if reason != OK:
            if reason in (LENGTH, IPCSUM, ICRC):
                stats[VERDICT_COUNTERS[reason]] += 1
            self._rollback(port, aprio, hdr, outcome.meta, cells, outcome.carved)
            if cycle is not None and verdict_cycle is not None:
                self.held_frames.append(HeldFrame(cycle, verdict_cycle, cells, cells_used))
            outcome.reason = reason
            return outcome

        # surplus of the charge over the cells held
        queue = self.queues[8 * port + aprio]
        self._release(port, queue, max(cells - cells_used, 0), outcome.carved)
        data_out = body
        if outcome.meta.mark and hdr.ecn != ECN_CE:
            data_out = ce_rewrite(body, hdr)
        outcome.data = data_out
        self.buffered += 1
        return outcome

    def telem_enabled(self, port):
        """TELEM.EN of the port as last written."""
        return bool(self.regs[regs.port_reg(port, regs.P_TELEM)] & regs.TELEM_EN)

    def port_mac(self, port):
        return pfcrx.mac_bytes(self.regs[regs.port_reg(port, regs.P_MAC_HI)],
                               self.regs[regs.port_reg(port, regs.P_MAC_LO)])

    def _control(self, port, control):
        """A control frame, whatever CTRL.PORT_EN says: one counter, and no cell."""
        stats = self.port_stats[port]
        reason, counter = CONTROL_COUNTERS[control.kind]
        stats[counter] += 1
        for prio in control.xoff_prios():
            stats[f"PFC_RX_XOFF{prio}"] += 1
        return Outcome(False, reason, control=control)

    # pause reception status
    def pfc_rx_stuck(self, port, prio):
        """The stuck watch of (port, prio) fires."""
        addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)
        self.regs[addr] |= 1 << prio
        self.int_status |= 1 << regs.INT_PFC_RX_STUCK

    def set_pfc_rx_pause(self, port, value):
        """The port's tx_pause bits as last seen, which PFC_RX_PAUSE reads."""
        self.pfc_rx_pause[port] = value & 0xFF
        self.regs[regs.port_reg(port, regs.P_PFC_RX_PAUSE)] = value & 0xFF

    def _verdict(self, hdr, body, wire_len, fcs_error, oversize):
        if oversize:
            return OVERSIZE
        if fcs_error:
            return FCS
        if hdr.ipv:
            length = len(body)
            expected = hdr.l3off + hdr.ip_len
            if length != expected and not (expected < length <= 60 + 4 * hdr.ntags):
                return LENGTH
            if hdr.ipv == 4 and not ipv4_header_ok(body, hdr.l3off, hdr.ihl):
                return IPCSUM
            if hdr.roce and not icrc_ok(body, hdr):
                return ICRC
        return OK

    def held(self, cycle):
        """Cells the cap counts beyond the model's charged_total in a decision at cycle.

        A failed frame keeps its charge in the block until the third cycle after its verdict, which the model
        has already taken back, and holds its written cells from the first cycle after the verdict until the
        free lists have them back, one per cycle."""
        total = 0
        kept = []
        for frame in self.held_frames:
            returned = cycle - frame.verdict - 1
            if frame.decided <= cycle <= frame.verdict + 2:
                total += frame.charge
            if returned >= 0:
                total += max(frame.written - returned, 0)
            if cycle < frame.verdict + frame.written + HELD_KEEP:
                kept.append(frame)
        self.held_frames = kept
        return total

    # the pool rules, shared by the model's queues and the bounds that follow them
    def floor_split(self, counts, port, prio, cells):
        """The cells of a charge that go to the queue's floor, and the rest."""
        to_floor = min(cells, max(self.queue_cfg(port, prio, regs.Q_FLOOR) - counts.floor_used, 0))
        return to_floor, cells - to_floor

    def shared_check(self, counts, port, prio, rest):
        """Whether rest cells pass the shared check, with the dynamic threshold of the queue's ALPHA."""
        shared_total = sum(q.shared_used for q in self.queues)
        free = max(self.cfg(regs.SHARED_POOL) - shared_total, 0)
        alpha = self.queue_cfg(port, prio, regs.Q_ALPHA)
        alpha = alpha - 16 if alpha & 8 else alpha
        threshold = min(free << alpha if alpha >= 0 else free >> -alpha, 32767)
        return rest == 0 or (rest <= free and counts.shared_used < threshold)

    def apply_charge(self, counts, port, prio, to_floor, rest, to_headroom):
        """Adds a charge to the counts and tells whether it takes a lossless queue into XOFF."""
        counts.floor_used += to_floor
        if to_headroom:
            counts.hdrm_used += rest
        else:
            counts.shared_used += rest
        lossless = bool((self.port_cfg(port, regs.P_CFG) >> (8 + prio)) & 1)
        floor = self.queue_cfg(port, prio, regs.Q_FLOOR)
        pfc_occupancy = counts.floor_used + counts.shared_used + counts.hdrm_used
        return lossless and (pfc_occupancy > floor + self.queue_cfg(port, prio, regs.Q_XOFF) or to_headroom)

    def _admit(self, port, hdr, aprio, cells, now_us, cycle=None):
        stats = self.port_stats[port]
        qid = 8 * port + aprio
        queue = self.queues[qid]
        lossless = bool((self.port_cfg(port, regs.P_CFG) >> (8 + aprio)) & 1)
        entry = self.qp(hdr.qpn) if hdr.roce else None

        if hdr.roce and entry is None:
            stats["DROP_UNKNOWN_QP"] += 1
            return Outcome(False, UNKNOWN_QP)
        if queue.drop_mode:
            return self._queue_drop(qid, "DROPMODE")
        held = 0 if cycle is None else self.held(cycle) + min(DECISION_WRITTEN, cells)
        if self.charged_total + held + cells > NUM_CELLS - CAP_MARGIN:
            if lossless:
                self.int_status |= 1 << regs.INT_LOSSLESS_DROP
            return self._queue_drop(qid, "CAP")

        # carve
        carve = self.port_cfg(port, regs.P_CARVE)
        if read_response(hdr):
            if self.carve_port_used[port] + cells <= carve:
                return self._charge(port, hdr, aprio, cells, now_us, entry, carved=True)
            if carve:
                stats["CARVE_MISS"] += 1

        forced = False
        if entry is not None and entry.limit and entry.occ + cells > entry.limit:
            if not lossless:
                return self._queue_drop(qid, "QPLIMIT")
            forced = True
            stats["QP_LIMIT_MARK"] += 1

        # pool check
        to_floor, rest = self.floor_split(queue, port, aprio, cells)
        shared_ok = self.shared_check(queue, port, aprio, rest)
        to_headroom = False
        if not lossless or (shared_ok and not queue.xoff):
            if not shared_ok:
                return self._queue_drop(qid, "POOL")
        elif self.hdrm_port_used[port] + rest <= self.port_cfg(port, regs.P_HEADROOM):
            to_headroom = True
        else:
            self.int_status |= 1 << regs.INT_LOSSLESS_DROP
            return self._queue_drop(qid, "POOL")
        return self._charge(port, hdr, aprio, cells, now_us, entry, forced=forced, split=(to_floor, rest, to_headroom))

    def _charge(self, port, hdr, aprio, cells, now_us, entry, carved=False, forced=False, split=None):
        """ECN judgements on the occupancies before the charge, then the charge of an admitted frame."""
        stats = self.port_stats[port]
        queue = self.queues[8 * port + aprio]
        enq_depth = queue.occupancy
        mark = False
        if hdr.ecn in (1, 2):
            draw = self.ports[port].lfsr
            state = self.ports[port].lfsr
            self.ports[port].lfsr = (state >> 1) ^ (LFSR_POLY if state & 1 else 0)
            mark = self._judge(queue.occupancy, self.queue_cfg(port, aprio, regs.Q_ECN_MIN),
                               self.queue_cfg(port, aprio, regs.Q_ECN_MAX),
                               self.queue_cfg(port, aprio, regs.Q_ECN_SLOPE), draw)
            if entry is not None:
                mark |= self._judge(entry.occ, self.cfg(regs.QP_ECN_MIN), self.cfg(regs.QP_ECN_MAX),
                                    self.cfg(regs.QP_ECN_SLOPE), draw)
            mark |= forced
        if mark:
            stats["ECN_MARK"] += 1

        # charge
        self.charged_total += cells
        if carved:
            queue.carve_used += cells
            self.carve_port_used[port] += cells
            stats["CARVE_ADMIT"] += 1
        else:
            to_floor, rest, to_headroom = split
            to_headroom = to_headroom and rest > 0
            if to_headroom:
                self.hdrm_port_used[port] += rest
            if self.apply_charge(queue, port, aprio, to_floor, rest, to_headroom):
                self._set_xoff(queue, True)
        stats["ADMIT"] += 1
        gen = 0
        cnp = False
        if entry is not None:
            if not carved:
                entry.occ = min(entry.occ + cells, OCC_MAX)
            gen = entry.gen
            if mark or hdr.ecn == ECN_CE:
                interval = self.cfg(regs.CNP_INTERVAL)
                if not entry.cnp_recent or (now_us - entry.cnp_time) % 8192 >= interval:
                    cnp = True
                    stats["CNP_REQ"] += 1
                    entry.cnp_recent = True
                    entry.cnp_time = now_us % 8192
                    self.cnp_requests.append((hdr.qpn, port))
        qprio = entry.ovr_prio if entry is not None and entry.ovr_en else aprio
        meta = Meta(port=port, qprio=qprio, length=0, roce=hdr.roce, qpn=hdr.qpn if hdr.roce else 0, gen=gen,
                    opcode=hdr.opcode, psn=hdr.psn, cein=hdr.ecn == ECN_CE, mark=mark and hdr.ecn != ECN_CE,
                    cells=0 if carved else cells, aprio=aprio, carved=carved)
        return Outcome(True, OK, meta=meta, cnp=cnp, enq_depth=enq_depth, carved=carved, charge=cells)

    @staticmethod
    def _judge(depth, low, high, slope, draw):
        if depth < low:
            return False
        if depth > high:
            return True
        return (depth - low) * slope > draw

    def _queue_drop(self, qid, reason):
        self.drop_stats[qid][reason] += 1
        return Outcome(False, reason)

    def _rollback(self, port, aprio, hdr, meta, cells, carved=False):
        self._release(port, self.queues[8 * port + aprio], cells, carved)
        if hdr.roce and not carved:
            entry = self.qp(hdr.qpn)
            if entry is None or entry.gen != meta.gen:
                self.global_stats["UNCH_GEN_MISMATCH"] += 1
            else:
                entry.occ = max(entry.occ - cells, 0)

    def _release_cell(self, port, queue):
        if queue.hdrm_used:
            queue.hdrm_used -= 1
            self.hdrm_port_used[port] -= 1
        elif queue.shared_used:
            queue.shared_used -= 1
        elif queue.floor_used:
            queue.floor_used -= 1
        self.charged_total -= 1
        if queue.drop_mode and not queue.pfc_occupancy:
            queue.drop_mode = False
        if queue.xoff and not queue.hdrm_used and self.below_xon(queue.port, queue.prio, queue.pfc_occupancy):
            self._set_xoff(queue, False)

    def _release(self, port, queue, cells, carved):
        """A release of cells of one packet, by its carved bit."""
        if carved:
            self._release_carved(port, queue, cells)
            return
        for _ in range(cells):
            self._release_cell(port, queue)

    def _release_carved(self, port, queue, cells):
        """A release of a carved packet, which leaves the other pools and the XOFF state alone."""
        queue.carve_used -= cells
        self.carve_port_used[port] -= cells
        self.charged_total -= cells

    def storm(self, port, prio):
        """The storm watchdog puts a queue in drop mode, which sends an XON."""
        queue = self.queues[8 * port + prio]
        queue.drop_mode = True
        self._set_xoff(queue, False)
        self.global_stats["STORM"] += 1
        self.int_status |= 1 << regs.INT_STORM

    def _set_xoff(self, queue, state):
        if queue.xoff == state:
            return
        queue.xoff = state
        if self.pfc_listener is not None:
            self.pfc_listener(queue.port, queue.prio, state)

    # host side
    def delivered(self, meta, cells_used):
        """The host has read every cell of a packet."""
        queue = self.queues[8 * meta.port + meta.aprio]
        self._release(meta.port, queue, cells_used, meta.carved)
        self.buffered -= 1
        self.global_stats["HOST_PKTS"] += 1

    def undo_admission(self, outcome):
        """Takes back a forwarded frame that the block dropped at admission for a cause the model does not
        time, such as a full header queue. Its ECN draw and CNP request are not taken back."""
        meta = outcome.meta
        queue = self.queues[8 * meta.port + meta.aprio]
        self._release(meta.port, queue, outcome.cells_used, meta.carved)
        self.buffered -= 1
        stats = self.port_stats[meta.port]
        stats["ADMIT"] -= 1
        if meta.carved:
            stats["CARVE_ADMIT"] -= 1
        if meta.mark:
            stats["ECN_MARK"] -= 1
        if meta.roce and not meta.carved:
            entry = self.qp(meta.qpn)
            if entry is not None and entry.gen == meta.gen:
                entry.occ = max(entry.occ - meta.cells, 0)

    def credit_return(self, qpn, gen, cells):
        entry = self.qp(qpn)
        if entry is None:
            self.global_stats["CR_UNKNOWN_QP"] += 1
        elif entry.gen != gen & 0xF:
            self.global_stats["CR_GEN_MISMATCH"] += 1
        elif cells > entry.occ:
            entry.occ = 0
            self.global_stats["CR_UNDERFLOW"] += 1
            self.int_status |= 1 << regs.INT_CR_UNDERFLOW
        else:
            entry.occ -= cells

    # expected register contents
    def counter(self, addr):
        """Expected 64-bit value of the counter whose low word is at addr, or None."""
        if regs.PSTAT_BASE <= addr < regs.PSTAT_BASE + regs.PSTAT_STRIDE * self.num_ports:
            port, offset = divmod(addr - regs.PSTAT_BASE, regs.PSTAT_STRIDE)
            index = offset // 8
            if index < len(regs.PORT_STATS):
                return self.port_stats[port][regs.PORT_STATS[index]]
        if regs.GSTAT_BASE <= addr < regs.GSTAT_BASE + 8 * len(regs.GLOBAL_STATS):
            return self.global_stats[regs.GLOBAL_STATS[(addr - regs.GSTAT_BASE) // 8]]
        if regs.DSTAT_BASE <= addr < regs.DSTAT_BASE + 0x20 * 8 * self.num_ports:
            qid, offset = divmod(addr - regs.DSTAT_BASE, 0x20)
            return self.drop_stats[qid][regs.DROP_REASONS[offset // 8]]
        return None

    def counter_addrs(self):
        addrs = []
        for port in range(self.num_ports):
            for name in regs.PORT_STATS:
                addrs.append((f"port{port}.{name}", regs.port_stat(port, name)))
        for name in regs.GLOBAL_STATS:
            addrs.append((name, regs.global_stat(name)))
        for qid in range(8 * self.num_ports):
            for reason in regs.DROP_REASONS:
                addrs.append((f"queue{qid}.{reason}", regs.drop_stat(qid, reason)))
        return addrs
