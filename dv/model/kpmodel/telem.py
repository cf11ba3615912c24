import copy
import math
from collections import deque
from dataclasses import dataclass, field

from scapy.layers.inet import IP, in4_chksum
from scapy.layers.inet6 import IPv6, in6_chksum
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.utils import checksum

from . import packets

TUSER_BIT = 93
TRAILER_BYTES = 4
CELL_BYTES = 64
DEPTH_BITS = 14
DEPTH_MAX = (1 << DEPTH_BITS) - 1
# cells that the host output holds read ahead of host_tready
HOST_STAGE_CELLS = 16
# a cell is read no earlier than the offer of the host beat this many beats ahead of its own
READ_AHEAD_BEATS = 24
# cycles after a frame's last beat by which it is decided, and a failed frame's charge released, by build
DECIDE_CYCLES = {1: 64, 4: 1024}
# host beats accepted from the bvalid of a TELEM write on, after which every packet takes the new value
ENABLE_SETTLE_BEATS = 24
ACCEPTED_LOG = 1024
INF = math.inf


def ceil_div(a, b):
    return -(-a // b)


def saturate(depth):
    return min(max(depth, 0), DEPTH_MAX)


def stored_cells(length):
    """Cells of a frame of length bytes without FCS, which its FCS or trailer completes."""
    return ceil_div(length + TRAILER_BYTES, CELL_BYTES)


def host_beats(length, stamped):
    return ceil_div(length + TRAILER_BYTES if stamped else length, CELL_BYTES)


def last_keep(length, stamped):
    """Bytes kept in the last host beat."""
    total = length + TRAILER_BYTES if stamped else length
    return (total - 1) % CELL_BYTES + 1


def trailer(enq, deq, reserved=0):
    word = (reserved << 28) | (saturate(enq) << DEPTH_BITS) | saturate(deq)
    return word.to_bytes(TRAILER_BYTES, "big")


@dataclass
class Trailer:
    reserved: int
    enq: int
    deq: int


def parse_trailer(data):
    word = int.from_bytes(bytes(data[:TRAILER_BYTES]), "big")
    return Trailer(reserved=word >> 28, enq=(word >> DEPTH_BITS) & DEPTH_MAX, deq=word & DEPTH_MAX)


# enable
@dataclass
class EnableWrite:
    cycle: float
    value: bool
    counted: int = 0
    settled: float = None


class EnableWindow:
    """TELEM.EN of every port as a packet sees it, from the bvalid cycles of the writes and the host beats."""

    def __init__(self, num_ports):
        self.num_ports = num_ports
        self.reset()

    def reset(self):
        self.writes = [[] for _ in range(self.num_ports)]
        self.pending = []
        self.accepted = deque(maxlen=ACCEPTED_LOG)

    def written(self, port, value, cycle=None):
        """A write of TELEM whose bvalid rose in cycle; without a cycle the value is in force at once."""
        write = EnableWrite(-INF if cycle is None else cycle, bool(value & 1))
        if cycle is None:
            write.settled = -INF
        else:
            # host beats accepted between bvalid and this call count already
            write.counted = sum(1 for accepted in self.accepted if accepted >= cycle)
            if write.counted >= ENABLE_SETTLE_BEATS:
                write.settled = [accepted for accepted in self.accepted if accepted >= cycle][ENABLE_SETTLE_BEATS - 1]
            else:
                self.pending.append(write)
        self.writes[port].append(write)

    def beat_accepted(self, cycle):
        self.accepted.append(cycle)
        for write in self.pending:
            if cycle >= write.cycle:
                write.counted += 1
                if write.counted == ENABLE_SETTLE_BEATS:
                    write.settled = cycle
        self.pending = [write for write in self.pending if write.settled is None]

    def value(self, port):
        return self.writes[port][-1].value if self.writes[port] else False

    def allowed(self, port, offer):
        """The values that a packet of the port whose first beat is offered in cycle offer may take."""
        values = {False}
        for write in self.writes[port]:
            if offer < write.cycle:
                break
            if write.settled is not None and offer > write.settled:
                values = {write.value}
            else:
                values.add(write.value)
        return values


# depths in port terms
LOW_CHARGE, LOW_GONE, HIGH_CHARGE, HIGH_GONE = range(4)


@dataclass
class Release:
    cells: int
    earliest: float = INF
    latest: float = INF


@dataclass
class Charged:
    """One admitted frame of an accounting queue, with the cycles between which its charge and releases land."""
    outcome: object
    queue: int
    charge: int
    stored: int
    first: int
    forwarded: bool
    last: float = INF
    decided: float = INF
    offer: float = INF
    surplus: Release = None
    rollback: Release = None
    releases: list = field(default_factory=list)

    @property
    def delivered(self):
        return self.offer != INF

    def events(self):
        # A change that must have happened by a cycle may still land in that cycle's sample, so it is certain
        # only from the next cycle on.
        yield min(self.decided, self.offer) + 1, LOW_CHARGE, self.charge
        yield self.first, HIGH_CHARGE, self.charge
        for release in self.releases:
            yield release.earliest, LOW_GONE, release.cells
            yield release.latest + 1, HIGH_GONE, release.cells

    def gone_by(self, cycle):
        """Whether every cell has left the counters before cycle."""
        return sum(release.cells for release in self.releases if release.latest < cycle) >= self.charge


@dataclass
class Window:
    """Smallest and largest occupancy of a packet's accounting queue in its window, without its own cells."""
    low: int
    high: int

    def holds(self, depth):
        return saturate(self.low) <= depth <= saturate(self.high)

    def exact(self):
        return self.low == self.high


@dataclass
class Bounds:
    enq: Window
    deq: Window


class DepthWindow:
    """Occupancy of every accounting queue between its earliest and latest charge and release points.

    A frame is charged no earlier than the acceptance of its first beat and no later than its decision, which
    comes at most decide_cycles after its last beat. A failed frame's charge leaves between its last beat and
    that bound. The surplus of a frame charged more cells than it is stored in leaves between its last beat and
    the offer of its first host beat. Each cell leaves no later than the offer of its host beat and no earlier
    than the offer of the host beat 24 beats before it. A cell without a host beat of its own, the FCS cell of
    a packet without a trailer, leaves by the offer of the packet's last beat.

    A packet's bounds need the host beats of the 24 beats after its first, so they are given once those
    packets have arrived, to the check passed with the packet, or by flush().
    """

    def __init__(self, decide_cycles=DECIDE_CYCLES[4]):
        self.decide_cycles = decide_cycles
        self.reset()

    def reset(self):
        self.frames = {}
        self.queues = {}
        self.recent = deque(maxlen=READ_AHEAD_BEATS)
        self.beats = 0
        self.waiting = []
        self.now = 0

    def __deepcopy__(self, memo):
        # frames are found by the identity of their outcomes, which a copy of the model replaces
        clone = DepthWindow.__new__(DepthWindow)
        memo[id(self)] = clone
        for name, value in vars(self).items():
            setattr(clone, name, copy.deepcopy(value, memo))
        clone.frames = {id(frame.outcome): frame for frames in clone.queues.values() for frame in frames}
        return clone

    def frame(self, outcome):
        return self.frames.get(id(outcome))

    def started(self, outcome, cycle):
        """A frame whose first beat was accepted in cycle, once the model has decided it."""
        meta = outcome.meta
        if meta is None or not outcome.admitted:
            return None
        queue = 8 * meta.port + meta.aprio
        charge = getattr(outcome, "charge", 0) or meta.cells
        frame = Charged(outcome, queue, charge, outcome.cells_used, cycle, outcome.forwarded)
        if outcome.forwarded:
            if frame.charge > frame.stored:
                frame.surplus = Release(frame.charge - frame.stored)
                frame.releases.append(frame.surplus)
        else:
            frame.rollback = Release(frame.charge)
            frame.releases.append(frame.rollback)
        self.frames[id(outcome)] = frame
        self.queues.setdefault(queue, []).append(frame)
        self.now = max(self.now, cycle)
        return frame

    def ended(self, outcome, cycle):
        """The frame's last beat was accepted in cycle."""
        frame = self.frame(outcome)
        if frame is None:
            return
        frame.last = cycle
        frame.decided = cycle + self.decide_cycles
        if frame.surplus is not None:
            frame.surplus.earliest = cycle
        if frame.rollback is not None:
            frame.rollback.earliest = cycle
            frame.rollback.latest = frame.decided
        self.now = max(self.now, cycle)

    def withdrawn(self, outcome):
        """A frame that the block dropped for a cause the model does not time."""
        frame = self.frames.pop(id(outcome), None)
        if frame is not None:
            self.queues[frame.queue].remove(frame)

    def sweep(self, packet, start, end, earlier_only=False):
        """Smallest and largest occupancy of the packet's accounting queue without the packet, over the cycles
        start to end, with only the frames whose first beat came before the packet's when earlier_only."""
        events = []
        for frame in self.queues.get(packet.queue, ()):
            if frame is packet or frame.first > end or (earlier_only and frame.first >= packet.first):
                continue
            for cycle, kind, cells in frame.events():
                if cycle <= end:
                    events.append((cycle, kind, cells, frame))
        events.sort(key=lambda event: event[0])

        state = {}
        totals = [0, 0]

        def apply(kind, cells, frame):
            counts = state.setdefault(id(frame), [0, 0, 0, 0, frame.charge])
            before = contribution(counts)
            counts[kind] += cells
            after = contribution(counts)
            totals[0] += after[0] - before[0]
            totals[1] += after[1] - before[1]

        index = 0
        while index < len(events) and events[index][0] <= start:
            apply(*events[index][1:])
            index += 1
        low, high = totals
        while index < len(events):
            cycle = events[index][0]
            while index < len(events) and events[index][0] == cycle:
                apply(*events[index][1:])
                index += 1
            low = min(low, totals[0])
            high = max(high, totals[1])
        return Window(low, high)

    def bounds(self, outcome, offer=None):
        """Bounds of both depths of a packet whose first host beat is offered in cycle offer.

        Both samples lie between the acceptance of the packet's first beat and that offer. ENQ_DEPTH is also
        held to the frames that arrived before the packet, because admission decides in arrival order, and
        DEQ_DEPTH is sampled at the first cell read, which comes after the packet's last beat."""
        packet = self.frame(outcome)
        end = packet.offer if offer is None else offer
        window = self.sweep(packet, packet.first, end)
        earlier = self.sweep(packet, packet.first, packet.first, earlier_only=True)
        enq = Window(window.low, min(window.high, earlier.high))
        deq = self.sweep(packet, min(packet.last, end), end)
        return Bounds(enq, deq)

    def delivered(self, outcome, offers, check=None):
        """The host has taken a packet whose beats were first offered in the cycles offers, in host order.
        check, when given, is called with the packet's bounds once they are known."""
        packet = self.frame(outcome)
        if packet is None or not offers:
            return
        packet.offer = offers[0]
        if packet.surplus is not None:
            packet.surplus.latest = offers[0]

        beats = list(self.recent) + list(offers)
        base = len(self.recent)
        for cell in range(packet.stored):
            beat = min(cell, len(offers) - 1)
            index = base + beat
            earliest = beats[index - READ_AHEAD_BEATS] if index >= READ_AHEAD_BEATS else -INF
            packet.releases.append(Release(1, earliest, offers[beat]))
        if check is not None:
            self.waiting.append((self.beats + READ_AHEAD_BEATS, packet, check))
        self.beats += len(offers)
        self.recent.extend(offers)
        self.now = max(self.now, offers[-1])

        ready = [entry for entry in self.waiting if entry[0] < self.beats]
        self.waiting = [entry for entry in self.waiting if entry[0] >= self.beats]
        for _, waiting, waiting_check in ready:
            waiting_check(self.bounds(waiting.outcome))
        self._prune(packet.queue)

    def flush(self):
        """Gives the bounds of every packet still waiting for later host beats, once the host stream has
        ended."""
        waiting, self.waiting = self.waiting, []
        for _, packet, check in waiting:
            check(self.bounds(packet.outcome))

    def deq_exact(self, outcome, offer):
        """Stored cells of the later packets of the accounting queue still in the buffer, those accepted by the
        offer of the packet's first host beat, for a queue that is drained with arrivals stopped."""
        packet = self.frame(outcome)
        return sum(frame.stored for frame in self.queues.get(packet.queue, ())
                   if frame.forwarded and not frame.delivered and packet.first < frame.first <= offer)

    def enq_exact(self, outcome):
        """ENQ_DEPTH of a packet where no cell of its accounting queue can be read and no charge released from the
        first beat of the earliest frame still charged up to the packet's decision bound, or None.

        An earlier frame counts with its charge less the releases that came before the packet's first beat, and
        no other release of it may land by the bound. The reads of a frame still in the buffer come after the
        packet's host beats, so this is asked once those beats are known, as the bounds are."""
        packet = self.frame(outcome)
        if packet is None or packet.decided == INF:
            return None
        # the decision comes before the first host beat, which may be well inside the bound
        decided = min(packet.decided, packet.offer)
        depth = 0
        for frame in self.queues.get(packet.queue, ()):
            if frame is packet or frame.first >= packet.first:
                continue
            remaining = frame.charge
            for release in frame.releases:
                if release.latest < packet.first:
                    remaining -= release.cells
                elif release.earliest <= decided:
                    return None
            depth += max(remaining, 0)
        return depth

    def _prune(self, queue):
        frames = self.queues[queue]
        starts = [frame.first for frame in frames if not frame.delivered and frame.forwarded]
        starts += [packet.first for _, packet, _ in self.waiting]
        horizon = min(starts + [self.now])
        kept = []
        for frame in frames:
            if (frame.delivered or not frame.forwarded) and frame.gone_by(horizon):
                self.frames.pop(id(frame.outcome), None)
            else:
                kept.append(frame)
        self.queues[queue] = kept


def contribution(counts):
    """Low and high occupancy of one frame from its counts of charges and releases by a cycle."""
    low_charge, low_gone, high_charge, high_gone, charge = counts
    low = max(min(low_charge, charge) - low_gone, 0)
    high = max(min(high_charge, charge) - high_gone, 0)
    return low, high


@dataclass
class Stamp:
    """A stamped packet as the host saw it, with what the model expects of its trailer."""
    meta: object
    enq: int
    deq: int
    bounds: Bounds
    offer: int
    enq_exact: int = None
    deq_exact: int = None
    outcome: object = None
    enq_condition: int = None


class Telemetry:
    """The model's view of the trailers: the enable each packet samples and the depths it may carry."""

    def __init__(self, num_ports):
        self.enable = EnableWindow(num_ports)
        self.depths = DepthWindow(DECIDE_CYCLES[num_ports])

    def reset(self):
        self.enable.reset()
        self.depths.reset()


# the frame's own checks, with scapy
def frame_problems(frame):
    """The IP and UDP length and checksum checks and the ICRC check that fail in a frame without FCS, by name."""
    problems = {}
    layer = Ether(frame).payload
    ntags = 0
    while isinstance(layer, (Dot1Q, Dot1AD)) and ntags < 2:
        ntags += 1
        layer = layer.payload
    l3off = 14 + 4 * ntags
    if isinstance(layer, (Dot1Q, Dot1AD)) or len(frame) < l3off + 1:
        return problems
    ethertype = int.from_bytes(frame[l3off - 2:l3off], "big")
    length = len(frame)
    if ethertype == 0x0800 and frame[l3off] & 0xF >= 5:
        ip = IP(frame[l3off:])
        header = frame[l3off:l3off + ip.ihl * 4]
        total = ip.len
        udp = l3off + ip.ihl * 4
        fragment = ip.flags.MF or ip.frag
        udp_proto = ip.proto == 17 and not fragment
        if checksum(header) != 0:
            problems["IPv4 checksum"] = f"0x{ip.chksum:04x}"
    elif ethertype == 0x86DD:
        ip = IPv6(frame[l3off:])
        total = 40 + ip.plen
        udp = l3off + 40
        udp_proto = ip.nh == 17
    else:
        return problems
    if l3off + total != length and not (l3off + total < length <= 60 + 4 * ntags):
        problems["IP length"] = f"{total} at offset {l3off} in {length} bytes"
        return problems
    if not udp_proto:
        return problems
    segment = bytes(frame[udp:l3off + total])
    if len(segment) < 8:
        problems["UDP length"] = f"{len(segment)} bytes after the IP header"
        return problems
    udp_len = int.from_bytes(segment[4:6], "big")
    udp_sum = int.from_bytes(segment[6:8], "big")
    if udp_len != len(segment):
        problems["UDP length"] = f"{udp_len}, {len(segment)} bytes after the IP header"
    if isinstance(ip, IP):
        if udp_sum and in4_chksum(17, ip, segment) != 0:
            problems["UDP checksum"] = f"0x{udp_sum:04x}"
    elif in6_chksum(17, ip, segment) != 0:
        problems["UDP checksum"] = f"0x{udp_sum:04x}"
    if int.from_bytes(segment[2:4], "big") == packets.ROCE_PORT:
        l3 = bytes(frame[l3off:l3off + total])
        if packets.icrc(l3) != l3[-4:]:
            problems["ICRC"] = f"{l3[-4:].hex()}, zlib gives {packets.icrc(l3).hex()}"
    return problems
