"""MAC models, cell monitor and the expected cell streams of the receive stage."""

import random
import zlib
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
CELL_BYTES = 64
MIN_FRAME = 64
CERR_FCS = 1
CERR_OVERSIZE = 2
CERR_ABORT = 4
EV_RX, EV_RUNT, EV_FCS, EV_OVERSIZE, EV_SYNC, EV_OVERFLOW = range(6)
EV_NAMES = ("rx_frames", "runt", "fcs", "oversize", "discard_sync", "overflow")
EV_COUNT = len(EV_NAMES)
LINE_RATE_GBPS = 25
CLOCK_MHZ = 333
WIRE_OVERHEAD = 20
PAUSE_EVENT_W = 136


def frame_bytes(rng, length):
    """A frame of the given length including a correct FCS."""
    body = bytes(rng.randrange(256) for _ in range(max(0, length - 4)))
    return (body + zlib.crc32(body).to_bytes(4, "little"))[:length]


def expected_cells(frame, max_frame, tuser=False):
    """Cells of one frame received from its start, and the events it raises."""
    events = [0] * EV_COUNT
    events[EV_RX] = 1
    if len(frame) < MIN_FRAME and len(frame) <= max_frame:
        events[EV_RUNT] = 1
        return [], events
    err = 0
    data = frame
    if len(frame) > max_frame:
        data = frame[:max_frame]
        err = CERR_OVERSIZE
        events[EV_OVERSIZE] = 1
    elif tuser:
        err = CERR_FCS
        events[EV_FCS] = 1
    return split_cells(data, err), events


def split_cells(data, last_err, zero_tail=False):
    cells = []
    count = -(-len(data) // CELL_BYTES)
    for index in range(count):
        chunk = data[index * CELL_BYTES:(index + 1) * CELL_BYTES]
        last = index == count - 1 and not zero_tail
        cells.append(Cell(chunk, index == 0, last, last_err if last else 0))
    if zero_tail:
        cells.append(Cell(b"", False, True, last_err))
    return cells


def aborted_cells(received, beat_bytes):
    """Cells of a frame whose port was disabled after `received` bytes had been taken.

    A frame ended before its second cell was queued is taken back whole."""
    if len(received) < 2 * CELL_BYTES:
        return []
    if len(received) % CELL_BYTES == 0:
        return split_cells(received, CERR_ABORT, zero_tail=True)
    return split_cells(received, CERR_ABORT)


@dataclass
class Cell:
    data: bytes
    first: bool
    last: bool
    err: int

    def __repr__(self):
        return f"Cell({len(self.data)}B first={int(self.first)} last={int(self.last)} err={self.err})"


@dataclass
class Frame:
    data: bytes
    tuser: bool = False
    gap_after: int = 0
    beat_gap_rate: float = 0.0
    accepted: list = field(default_factory=list)
    done_cycle: int = None


class Mac:
    """One port's MAC: streams queued frames as AXI4-Stream beats."""

    def __init__(self, port, beat_bytes, rng):
        self.port = port
        self.beat_bytes = beat_bytes
        self.rng = rng
        self.queue = []
        self.done = []
        self.current = None
        self.offset = 0
        self.gap = 0
        self.driving = False
        self.beat = (0, 0, 0, 0)
        self.hold_beat = False
        self.stalled = False

    def idle(self):
        return self.current is None and not self.queue and self.gap == 0 and not self.driving

    def after_edge(self, accepted, port_en, cycle=None):
        """Called with the result of the last edge; decides the next beat."""
        if self.driving and accepted:
            frame = self.current
            frame.accepted.append((self.offset, self.beat_size, port_en))
            self.offset += self.beat_size
            if self.offset >= len(frame.data):
                frame.done_cycle = cycle
                self.done.append(frame)
                self.gap = frame.gap_after
                self.current = None
            self.driving = False
        if self.driving:
            return
        if self.gap > 0:
            self.gap -= 1
            return
        if self.stalled:
            return
        if self.current is None and self.queue:
            self.current = self.queue.pop(0)
            self.offset = 0
        if self.current is None:
            return
        if self.current.beat_gap_rate and self.rng.random() < self.current.beat_gap_rate:
            return
        data = self.current.data
        chunk = data[self.offset:self.offset + self.beat_bytes]
        self.beat_size = len(chunk)
        last = self.offset + len(chunk) >= len(data)
        self.beat = (int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1, int(last),
                     int(last and self.current.tuser))
        self.driving = True


class IngressBench:
    def __init__(self, dut, seed, watchdog=300_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_ports = int(dut.NUM_PORTS.value)
        self.mac_w = int(dut.MAC_W.value)
        self.beat_bytes = self.mac_w // 8
        self.macs = [Mac(p, self.beat_bytes, self.rng) for p in range(self.num_ports)]
        self.cells = {p: [] for p in range(self.num_ports)}
        self.events = {p: [0] * EV_COUNT for p in range(self.num_ports)}
        self.ev_width = len(dut.ig_ev) // self.num_ports
        self.first_overflow = None
        self.cycle = 0
        self.watchdog = watchdog
        self.port_en = 0
        self.max_frame = [9216] * self.num_ports
        self.mac_addr = [0] * self.num_ports
        self.hold = 0
        self.bus_cycles = []
        self.in_reset = True
        self.tready_log = []
        # (cycle, kind, pause record) of the control frame outcomes and of the runt and FCS events
        self.ctrl_log = {p: [] for p in range(self.num_ports)}

    async def start(self, port_en=0, reset_cycles=3):
        dut = self.dut
        self.port_en = port_en
        # the receive hold covers reset, as the QP clear flag does in the block, and it
        # settles before the first clock edge
        self.hold = 1
        self.apply()
        self.drive()
        dut.clk_en_extra.value = 0
        dut.merge_hold.value = 0
        await fall_reset(dut.clk, dut.rst_n)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        cocotb.start_soon(self.run())
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.hold = 0
        self.apply()
        self.in_reset = False

    def apply(self):
        dut = self.dut
        dut.cs_port_en.value = self.port_en
        dut.cs_max_frame.value = sum(v << (14 * p) for p, v in enumerate(self.max_frame))
        dut.cs_mac_addr.value = sum(v << (48 * p) for p, v in enumerate(self.mac_addr))
        # the register block's flag that the address is not zero
        dut.cs_mac_set.value = sum(int(v != 0) << p for p, v in enumerate(self.mac_addr))
        dut.cs_rx_hold.value = self.hold

    def drive(self):
        dut = self.dut
        tdata = tkeep = tvalid = tlast = tuser = 0
        for mac in self.macs:
            if mac.driving:
                data, keep, last, user = mac.beat
                tdata |= data << (mac.port * self.mac_w)
                tkeep |= keep << (mac.port * self.beat_bytes)
                tvalid |= 1 << mac.port
                tlast |= last << mac.port
                tuser |= user << mac.port
        dut.mac_rx_tdata.value = tdata
        dut.mac_rx_tkeep.value = tkeep
        dut.mac_rx_tvalid.value = tvalid
        dut.mac_rx_tlast.value = tlast
        dut.mac_rx_tuser.value = tuser

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            assert self.cycle < self.watchdog, f"watchdog: {self.cycle} cycles"
            tready = int(dut.mac_rx_tready.value)
            tvalid = int(dut.mac_rx_tvalid.value)
            self.tready_log.append((self.cycle, int(dut.rst_n.value), tready))
            if int(dut.ig_cell_valid.value):
                self.record_cell()
            ev = int(dut.ig_ev.value)
            for port in range(self.num_ports):
                for k in range(min(EV_COUNT, self.ev_width)):
                    if (ev >> (port * self.ev_width + k)) & 1:
                        self.events[port][k] += 1
                        if k == EV_OVERFLOW and self.first_overflow is None:
                            self.first_overflow = self.cycle
            self.record_ctrl(ev)
            accepted = tvalid & tready
            enabled = int(dut.cs_port_en.value)
            await FallingEdge(dut.clk)
            for mac in self.macs:
                mac.after_edge((accepted >> mac.port) & 1, (enabled >> mac.port) & 1, self.cycle)
            self.drive()

    def record_ctrl(self, ev):
        dut = self.dut
        ctrl_ev = int(dut.ig_ctrl_ev.value)
        pause_valid = int(dut.ig_pause_valid.value)
        if not (ctrl_ev or pause_valid or ev):
            return
        pause_event = int(dut.ig_pause_event.value)
        for port in range(self.num_ports):
            log = self.ctrl_log[port]
            if (ev >> (port * self.ev_width + EV_RUNT)) & 1:
                log.append((self.cycle, "runt", None))
            if (ev >> (port * self.ev_width + EV_FCS)) & 1:
                log.append((self.cycle, "fcs", None))
            if (ctrl_ev >> port) & 1:
                log.append((self.cycle, "discard", None))
            if (pause_valid >> port) & 1:
                record = (pause_event >> (port * PAUSE_EVENT_W)) & ((1 << PAUSE_EVENT_W) - 1)
                enables = record & 0xFF
                times = tuple((record >> (8 + 16 * prio)) & 0xFFFF for prio in range(8))
                log.append((self.cycle, "pause", (enables, times)))

    def record_cell(self):
        dut = self.dut
        port = int(dut.ig_cell_port.value)
        size = int(dut.ig_cell_bytes.value)
        first = int(dut.ig_cell_first.value)
        last = int(dut.ig_cell_last.value)
        err = int(dut.ig_cell_err.value)
        assert port < self.num_ports, f"cell of port {port}"
        assert size <= CELL_BYTES, f"{size} bytes in a cell"
        assert last or size == CELL_BYTES, f"port {port}: a cell other than the last holds {size} bytes"
        assert last or err == 0, f"port {port}: error bits on a cell other than the last"
        assert size > 0 or (last and err & CERR_ABORT), f"port {port}: an empty cell that is not an abort"
        data = int(dut.ig_cell_data.value).to_bytes(CELL_BYTES, "little")[:size]
        self.cells[port].append(Cell(data, bool(first), bool(last), err))
        self.bus_cycles.append(self.cycle)

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def drain(self, limit=20000):
        """Waits until every MAC is idle and the unit is no longer busy."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if all(mac.idle() for mac in self.macs) and int(self.dut.ig_busy.value) == 0:
                break
        else:
            raise AssertionError("the MACs or the unit never went idle")
        await self.wait(4)

    def send(self, port, frame, tuser=False, gap_after=0, beat_gap_rate=0.0):
        item = Frame(frame, tuser, gap_after, beat_gap_rate)
        self.macs[port].queue.append(item)
        return item

    def set_port_en(self, value):
        self.port_en = value
        self.dut.cs_port_en.value = value

    def set_max_frame(self, port, value):
        self.max_frame[port] = value
        self.apply()

    def take_cells(self, port):
        cells = self.cells[port]
        self.cells[port] = []
        return cells

    def take_events(self, port):
        events = self.events[port]
        self.events[port] = [0] * EV_COUNT
        return events


def frames_of(cells):
    """Cells of one port grouped into frames."""
    frames, current = [], []
    for cell in cells:
        current.append(cell)
        if cell.last:
            frames.append(current)
            current = []
    assert not current, "a frame without its last cell"
    return frames


def paced_gap(length, beat_bytes):
    """Idle cycles after a frame so that the port keeps to its line rate with preamble and gap."""
    wire_cycles = -(-(length + WIRE_OVERHEAD) * 8 * CLOCK_MHZ // (LINE_RATE_GBPS * 1000))
    beats = -(-length // beat_bytes)
    return max(0, wire_cycles - beats)


def compare(port, got, want):
    assert len(got) == len(want), f"port {port}: {len(got)} cells, expected {len(want)}: {got[:6]} / {want[:6]}"
    for index, (have, expect) in enumerate(zip(got, want)):
        assert have == expect, f"port {port} cell {index}: {have} expected {expect}"
