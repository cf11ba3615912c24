"""PFC reception: the control frame rules, the pause timer bounds and the stuck watch bound.

Cycle numbers follow one convention throughout. Cycle c ends at rising edge c, so a beat accepted in cycle A
is taken at edge A, and a registered output set by edge e holds in cycle e + 1 and later.
"""
from bisect import bisect_right
from dataclasses import dataclass, field
from fractions import Fraction
from itertools import product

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

    port_mac is the port's address as six destination bytes, which matches only while it is not zero. The class
    does not depend on CTRL.PORT_EN.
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
    own = any(port_mac) and dst == bytes(port_mac)
    if len(wire) != PFC_BYTES or opcode != OP_PFC or not (dst == PFC_DST or own):
        return ControlClass(CONSUMED)
    enables = wire[17]
    times = tuple(int.from_bytes(wire[18 + 2 * prio:20 + 2 * prio], "big") for prio in range(PRIOS))
    return ControlClass(ACTED, enables, times)


def quantum(rate):
    """Cycles in one pause quantum at PFC_RX_RATE rate."""
    return Fraction(QUANTUM_SCALE, max(rate, 1))


def stored_rate(value):
    """PFC_RX_RATE as the register holds it after a write of value."""
    return max(value & 0x1FFFF, 1)


class RateSchedule:
    """PFC_RX_RATE of one port over the cycles, each value in force from its cycle until the next.

    The first value also holds before its cycle. A write whose bvalid cycle is not known yet is pending: the
    bounds then take the looser of the two cases, the value in force from the cycle the write was issued and
    the write not there at all.
    """

    def __init__(self, rate, cycle=0):
        self.cycles = [cycle]
        self.rates = [max(rate, 1)]
        self.pending = []
        self.version = 0

    def copy(self):
        other = RateSchedule(self.rates[0], self.cycles[0])
        other.cycles = list(self.cycles)
        other.rates = list(self.rates)
        return other

    def set(self, cycle, rate):
        """rate in force from cycle on, up to the next value already known."""
        index = bisect_right(self.cycles, cycle)
        if index and self.cycles[index - 1] == cycle:
            self.rates[index - 1] = max(rate, 1)
        else:
            self.cycles.insert(index, cycle)
            self.rates.insert(index, max(rate, 1))
        self.version += 1

    def add_pending(self, issued, rate):
        entry = [issued, max(rate, 1)]
        self.pending.append(entry)
        self.version += 1
        return entry

    def settle(self, entry, cycle, rate=None):
        self.pending.remove(entry)
        self.set(cycle, entry[1] if rate is None else rate)

    def variants(self):
        """Schedules that the pending writes allow: each one in force from its issue cycle, or absent."""
        if not self.pending:
            return [self]
        found = []
        for choice in product((False, True), repeat=len(self.pending)):
            other = self.copy()
            for taken, (issued, rate) in zip(choice, self.pending):
                if taken:
                    other.set(issued, rate)
            found.append(other)
        return found

    def rate_at(self, cycle):
        return self.rates[max(bisect_right(self.cycles, cycle) - 1, 0)]

    def _runs(self, start):
        """Runs of one rate over the cycles from start + 1 on: first cycle, end (exclusive, None for the last)
        and rate."""
        first = start + 1
        for index in range(max(bisect_right(self.cycles, first) - 1, 0), len(self.cycles)):
            end = self.cycles[index + 1] if index + 1 < len(self.cycles) else None
            yield first, end, self.rates[index]
            first = end

    def total(self, start, last):
        """S(start, last): the sum of R over the cycles start + 1 to last."""
        amount = 0
        for first, end, rate in self._runs(start):
            if first > last:
                break
            stop = last + 1 if end is None else min(end, last + 1)
            amount += (stop - first) * rate
        return amount

    def within(self, start, amount):
        """Last cycle y with S(start, y) at most amount."""
        counted = 0
        for first, end, rate in self._runs(start):
            fits = (amount - counted) // rate
            if end is None or fits < end - first:
                return first - 1 + fits
            counted += (end - first) * rate

    def reach(self, start, amount):
        """First cycle y from start with S(start, y) at least amount."""
        if amount <= 0:
            return start
        counted = 0
        for first, end, rate in self._runs(start):
            needed = -(-(amount - counted) // rate)
            if end is None or needed <= end - first:
                return first - 1 + needed
            counted += (end - first) * rate


def pause_bounds(accept, time, rate, offset=0):
    """Last cycle that must be high and first cycle that must be low after a load, for time above zero.

    rate is a PFC_RX_RATE value or a RateSchedule. offset moves the settling cycles, and a bench that numbers
    a value by the edge that sets it rather than by the cycle in which it holds takes -1.
    """
    settle = SETTLE + offset
    schedules = rate.variants() if isinstance(rate, RateSchedule) else [RateSchedule(rate)]
    paused = time * QUANTUM_SCALE
    ended = (time + 1) * QUANTUM_SCALE
    high_end = min(schedule.within(accept, paused) for schedule in schedules)
    low_from = max(schedule.reach(accept + 1, ended) + settle - 1 for schedule in schedules)
    return high_end, low_from


def stuck_window(rise, limit, tick_div):
    """First and last cycle in which PFC_RX_STUCK may be set, for a pause whose bit rose in cycle rise."""
    return rise + limit * tick_div, rise + (limit + 2) * tick_div + SETTLE


class LimitSchedule:
    """PFC_RX_LIMIT of one port as writes [issued, bvalid, value], bvalid None until it is known.

    A value may be in force from its write's issue cycle, and is in force from its bvalid cycle until the bvalid of
    the next write."""

    def __init__(self, cycle=0, value=0):
        self.writes = [[cycle, cycle, value]]

    def write(self, issued, value):
        entry = [issued, None, value & 0xFFFF]
        self.writes.append(entry)
        return entry

    @staticmethod
    def settle(entry, bvalid, value=None):
        entry[1] = bvalid
        if value is not None:
            entry[2] = value & 0xFFFF

    def spans(self):
        """(first, last, value) of the cycles in which each value may be in force, last None while open."""
        for index, (issued, _bvalid, value) in enumerate(self.writes):
            following = self.writes[index + 1] if index + 1 < len(self.writes) else None
            last = None if following is None or following[1] is None else following[1] - 1
            yield issued, last, value

    def steady(self):
        """(first, last, value) of the cycles in which each value alone is in force, last None while open."""
        for index, (_issued, bvalid, value) in enumerate(self.writes):
            if bvalid is None:
                continue
            following = self.writes[index + 1] if index + 1 < len(self.writes) else None
            last = None if following is None else following[0] - 1
            if last is None or last >= bvalid:
                yield bvalid, last, value


def stuck_bounds(rise, fall, limits, tick_div):
    """The first cycle in which PFC_RX_STUCK may be set for a pause, and the cycle by which it must be set.

    The pause's bit of tx_pause rose in cycle rise and fell in cycle fall (None while it holds), and limits is the
    port's LimitSchedule. The bit may be set where a limit above zero that may be in force, within the 8 cycles
    before, has been reached by the ticks since the rise. It must be set by the latest cycle of the window of a
    limit above zero that stays in force, counted from the rise, or by the next tick after the limit's bvalid plus
    the 8 cycles, whichever is later. Either cycle is None when the pause ends first."""
    tick = max(tick_div, 1)
    end = None if fall is None else fall + SETTLE
    first = None
    for start, last, value in limits.spans():
        if not value:
            continue
        cycle = max(start, rise + value * tick)
        if (last is None or cycle <= last + SETTLE) and (end is None or cycle <= end):
            first = cycle if first is None else min(first, cycle)
    must = None
    for start, last, value in limits.steady():
        if not value:
            continue
        cycle = max(rise + (value + 2) * tick + SETTLE, max(start, rise) + tick + SETTLE)
        if (last is None or cycle <= last) and (fall is None or cycle < fall):
            must = cycle if must is None else min(must, cycle)
    return first, must


@dataclass
class Load:
    cycle: int
    time: int
    rate: int
    schedule: RateSchedule = field(default=None, repr=False, compare=False)

    def bounds(self):
        """pause_bounds of the load under its port's rate schedule as now known."""
        if self.schedule is None:
            return pause_bounds(self.cycle, self.time, self.rate)
        cached = getattr(self, "_cached", None)
        if cached is None or cached[0] is not self.schedule or cached[1] != self.schedule.version:
            cached = (self.schedule, self.schedule.version, pause_bounds(self.cycle, self.time, self.schedule))
            self._cached = cached
        return cached[2]


class PauseTimers:
    """What tx_pause must be in every cycle, per port and priority, from the loads, the enables and resets.

    A load at cycle A replaces the bounds of the loads before it from A on. In cycles A to A + 7 the state is
    the one before the load where that cannot change: a timer that must be running in cycle A, or in the cycle
    at hand, and is loaded with time T above zero must stay running up to A + T x Q, and a stopped timer
    loaded with 0 stays stopped. A write of PFC_RX_EN may show from the cycle it is issued and has shown by its bvalid cycle
    plus 8. Each port keeps a RateSchedule of PFC_RX_RATE, and every bound of its loads is taken from it, so a
    write in the middle of a pause moves the bounds of the timers that run.
    """

    def __init__(self, num_ports, rate=None):
        self.num_ports = num_ports
        self.default_rate = DEFAULT_RATE.get(num_ports, DEFAULT_RATE[1]) if rate is None else rate
        self.reset(0)

    def reset(self, cycle):
        """A block reset whose rst_n fell in cycle."""
        self.reset_cycle = cycle
        self.rate = [self.default_rate] * self.num_ports
        self.rates = [RateSchedule(self.default_rate, cycle) for _ in range(self.num_ports)]
        self.loads = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        self.load_cycles = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        # [issued, settled, value]: a write may show from issued and has shown by settled
        self.enables = [[[cycle, cycle, 0]] for _ in range(self.num_ports)]
        self.boundaries = {cycle}

    def set_rate(self, port, rate, cycle=None):
        """PFC_RX_RATE of the port holds rate from cycle on.

        Without a cycle the value is taken to be in force once every bound of the port has ended, which is right
        where no timer of the port runs."""
        self.rate[port] = stored_rate(rate)
        self.rates[port].set(self.idle_from(port) if cycle is None else cycle, self.rate[port])
        self._rate_moved(port)

    def write_rate(self, port, issued, bvalid, value):
        """A PFC_RX_RATE write issued in cycle issued whose bvalid rose in cycle bvalid, or is still to rise (None).

        Returns the entry for settle_rate."""
        self.rate[port] = stored_rate(value)
        entry = (port, self.rates[port].add_pending(issued, self.rate[port]))
        if bvalid is not None:
            self.settle_rate(entry, bvalid)
        self._rate_moved(port)
        return entry

    def settle_rate(self, entry, bvalid, value=None):
        """The write's bvalid cycle, with the value stored if it differs from the one written."""
        port, pending = entry
        if value is not None:
            self.rate[port] = stored_rate(value)
        self.rates[port].settle(pending, bvalid, None if value is None else self.rate[port])
        self._rate_moved(port)

    def idle_from(self, port):
        """First cycle whose PFC_RX_RATE no bound of the port's loads depends on."""
        end = self.reset_cycle
        for loads in self.loads[port]:
            if loads:
                entry = loads[-1]
                end = max(end, entry.bounds()[1] if entry.time else entry.cycle + SETTLE)
        return end + 1

    def _rate_moved(self, port):
        for loads in self.loads[port]:
            for entry in loads[-(SETTLE + 1):]:
                self.boundaries.update(self.load_points(entry))

    @staticmethod
    def load_points(entry):
        """Cycles from which a load's own bound may change."""
        points = [entry.cycle, entry.cycle + SETTLE]
        if entry.time:
            high_end, low_from = entry.bounds()
            points += [high_end + 1, low_from]
        return points

    def load(self, port, accept, enables, times):
        """An acted-on frame whose last beat was accepted in cycle accept."""
        for prio in range(PRIOS):
            if not enables >> prio & 1:
                continue
            entry = Load(accept, times[prio], self.rates[port].rate_at(accept), self.rates[port])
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
            if entry.time and cycle <= entry.bounds()[0] and (before == HIGH or self._held(port, prio, count)):
                return HIGH
            if not entry.time and before == LOW:
                return LOW
            return EITHER
        if not entry.time:
            return LOW
        high_end, low_from = entry.bounds()
        if cycle <= high_end:
            return HIGH
        if cycle >= low_from:
            return LOW
        return EITHER

    def _held(self, port, prio, count):
        """Whether the loads before load count - 1 hold the timer running in its own cycle A."""
        entry = self.loads[port][prio][count - 1]
        version = None if entry.schedule is None else entry.schedule.version
        cached = getattr(entry, "_held_at_load", None)
        if cached is None or cached[0] != version:
            cached = (version, self.timer(port, prio, entry.cycle, count - 1) == HIGH)
            entry._held_at_load = cached
        return cached[1]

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
