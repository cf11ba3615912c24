"""PFC reception: the control frame rules, the pause timer bounds and the stuck watch bound.

Cycle numbers follow one convention throughout. Cycle c ends at rising edge c, so a beat accepted in cycle A
is taken at edge A, and a registered output set by edge e holds in cycle e + 1 and later.
"""
import math
from bisect import bisect_right
from dataclasses import dataclass
from fractions import Fraction

PRIOS = 8
CONTROL_TYPE = 0x8808
OP_PFC = 0x0101
OP_PAUSE = 0x0001
PFC_DST = bytes.fromhex("0180c2000001")
MIN_CONTROL_BYTES = 14
PFC_BYTES = 64
RUNT_BYTES = 64
QUANTUM_SCALE = 131072
DEFAULT_RATE = {1: 76800, 4: 19200}
MAX_TIME = 0xFFFF
SETTLE = 8

# classes of a frame at the MAC
DATA = "data"
SYNC = "sync"
RUNT = "runt"
FCS = "fcs"
ACTED = "acted"
CONSUMED = "consumed"

# what tx_pause must be in a cycle
HIGH = 1
LOW = 0
EITHER = None


@dataclass
class ControlClass:
    kind: str
    enables: int = 0
    times: tuple = (0,) * PRIOS

    @property
    def control(self):
        return self.kind in (RUNT, FCS, ACTED, CONSUMED)

    def xoff_prios(self):
        """Priorities that the frame counts in PFC_RX_XOFF."""
        if self.kind != ACTED:
            return []
        return [prio for prio in range(PRIOS) if self.enables >> prio & 1 and self.times[prio]]


def mac_bytes(mac_hi, mac_lo):
    """The port's MAC address as destination bytes 0 to 5."""
    return (((mac_hi & 0xFFFF) << 32) | (mac_lo & 0xFFFFFFFF)).to_bytes(6, "big")


def is_control(wire):
    return len(wire) >= MIN_CONTROL_BYTES and wire[12] == 0x88 and wire[13] == 0x08


def classify(wire, fcs_error, port_mac, in_sync=True):
    """Class of a frame with its FCS: data frames, then the control frame rows in order.

    port_mac is the port's address as six destination bytes. The class does not depend on CTRL.PORT_EN.
    """
    if not in_sync:
        return ControlClass(SYNC)
    if not is_control(wire):
        return ControlClass(DATA)
    if len(wire) < RUNT_BYTES:
        return ControlClass(RUNT)
    if fcs_error:
        return ControlClass(FCS)
    opcode = int.from_bytes(wire[14:16], "big")
    dst = bytes(wire[0:6])
    if len(wire) != PFC_BYTES or opcode != OP_PFC or dst not in (PFC_DST, bytes(port_mac)):
        return ControlClass(CONSUMED)
    enables = wire[17]
    times = tuple(int.from_bytes(wire[18 + 2 * prio:20 + 2 * prio], "big") for prio in range(PRIOS))
    return ControlClass(ACTED, enables, times)


def quantum(rate):
    """Cycles in one pause quantum at PFC_RX_RATE rate."""
    return Fraction(QUANTUM_SCALE, max(rate, 1))


def pause_bounds(accept, time, rate):
    """Last cycle that must be high and first cycle that must be low after a load, for time above zero."""
    q = quantum(rate)
    return math.floor(accept + time * q), math.ceil(accept + (time + 1) * q + SETTLE)


def stuck_window(rise, limit, tick_div):
    """First and last cycle in which PFC_RX_STUCK may be set, for a pause whose bit rose in cycle rise."""
    return rise + limit * tick_div, rise + (limit + 2) * tick_div + SETTLE


@dataclass
class Load:
    cycle: int
    time: int
    rate: int


class PauseTimers:
    """What tx_pause must be in every cycle, per port and priority, from the loads, the enables and resets.

    A load at cycle A replaces the bounds of the loads before it from A on. In cycles A to A + 7 the state is
    the one before the load where that cannot change: a timer that must be running and is loaded with time T
    above zero runs throughout, so it must stay running up to A + T x Q, and a stopped timer loaded with 0
    stays stopped. A write of PFC_RX_EN may show from the cycle it is issued and has shown by its bvalid cycle
    plus 8. PFC_RX_RATE is read at each load, so a test changes it only with no timer running.
    """

    def __init__(self, num_ports, rate=None):
        self.num_ports = num_ports
        self.default_rate = DEFAULT_RATE.get(num_ports, DEFAULT_RATE[1]) if rate is None else rate
        self.reset(0)

    def reset(self, cycle):
        """A block reset whose rst_n fell in cycle."""
        self.reset_cycle = cycle
        self.rate = [self.default_rate] * self.num_ports
        self.loads = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        self.load_cycles = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        # [issued, settled, value]: a write may show from issued and has shown by settled
        self.enables = [[[cycle, cycle, 0]] for _ in range(self.num_ports)]
        self.boundaries = {cycle}

    def set_rate(self, port, rate):
        self.rate[port] = max(rate & 0x1FFFF, 1)

    @staticmethod
    def load_points(entry):
        """Cycles from which a load's own bound may change."""
        points = [entry.cycle, entry.cycle + SETTLE]
        if entry.time:
            high_end, low_from = pause_bounds(entry.cycle, entry.time, entry.rate)
            points += [high_end + 1, low_from]
        return points

    def load(self, port, accept, enables, times):
        """An acted-on frame whose last beat was accepted in cycle accept."""
        for prio in range(PRIOS):
            if not enables >> prio & 1:
                continue
            entry = Load(accept, times[prio], self.rate[port])
            self.loads[port][prio].append(entry)
            self.load_cycles[port][prio].append(accept)
            self.boundaries.update(self.load_points(entry))

    def write_enable(self, port, issued, bvalid, value):
        """A PFC_RX_EN write issued in cycle issued whose bvalid rose in cycle bvalid, or is still to rise (None).

        Returns the entry for settle_enable."""
        entry = [issued, None if bvalid is None else bvalid + SETTLE, value & 0xFF]
        self.enables[port].append(entry)
        self.boundaries.add(issued)
        if bvalid is not None:
            self.boundaries.add(bvalid + SETTLE)
        return entry

    def settle_enable(self, entry, bvalid):
        entry[1] = bvalid + SETTLE
        self.boundaries.add(entry[1])

    def next_boundary(self, cycle):
        """First cycle after cycle in which a requirement may change, or None."""
        later = [b for b in self.boundaries if b > cycle]
        self.boundaries = set(later)
        return min(later) if later else None

    def next_after(self, port, prio, cycle):
        """First cycle after cycle in which the requirement of (port, prio) may change, or None."""
        points = []
        count = bisect_right(self.load_cycles[port][prio], cycle)
        for entry in self.loads[port][prio][max(count - SETTLE, 0):count + 1]:
            points += self.load_points(entry)
        for issued, settled, _value in self.enables[port]:
            points.append(issued)
            if settled is not None:
                points.append(settled)
        later = [point for point in points if point > cycle]
        return min(later) if later else None

    def timer(self, port, prio, cycle, count=None):
        """HIGH while the timer must run, LOW while it must be stopped, else EITHER."""
        loads = self.loads[port][prio]
        if count is None:
            count = bisect_right(self.load_cycles[port][prio], cycle)
        if count == 0:
            return LOW
        entry = loads[count - 1]
        if cycle < entry.cycle + SETTLE:
            before = self.timer(port, prio, cycle, count - 1)
            if entry.time and before == HIGH and cycle <= pause_bounds(entry.cycle, entry.time, entry.rate)[0]:
                return HIGH
            if not entry.time and before == LOW:
                return LOW
            return EITHER
        if not entry.time:
            return LOW
        high_end, low_from = pause_bounds(entry.cycle, entry.time, entry.rate)
        if cycle <= high_end:
            return HIGH
        if cycle >= low_from:
            return LOW
        return EITHER

    def enable(self, port, prio, cycle):
        """1 or 0 where the bit of PFC_RX_EN is settled in the cycle, else EITHER."""
        settled = None
        pending = set()
        for issued, done, value in self.enables[port]:
            bit = value >> prio & 1
            if done is not None and done <= cycle:
                settled = bit
            elif issued <= cycle:
                pending.add(bit)
        if settled is None or pending - {settled}:
            return EITHER
        return settled

    def expect(self, port, prio, cycle):
        """HIGH, LOW or EITHER for tx_pause bit (port, prio) in the cycle."""
        timer = self.timer(port, prio, cycle)
        enable = self.enable(port, prio, cycle)
        if timer == LOW or enable == 0:
            return LOW
        if timer == HIGH and enable == 1:
            return HIGH
        return EITHER

    def last_load(self, port, prio):
        loads = self.loads[port][prio]
        return loads[-1] if loads else None
