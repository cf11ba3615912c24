from dataclasses import dataclass, field

from . import regs
from .model import KpModel, ceil_div

HOST_STAGE_CELLS = 16
QUANTUM_BITS = 512
PFC_WIRE_BYTES = 84
PACKING_BYTES = 85
CELL_BYTES = 64
XOFF_REQUEST_CYCLES = 20


def headroom_allowance(max_frame, delay_bytes):
    """Cells one lossless priority needs after its crossing, by the headroom sizing rule."""
    return 2 * ceil_div(max_frame, CELL_BYTES) + 2 * ceil_div(delay_bytes + PFC_WIRE_BYTES, PACKING_BYTES)


def delay_bytes(response_cycles, cable_cycles, wire_bytes_per_cycle):
    """Wire bytes during the XOFF request time, the partner's response delay and the cable delay both ways."""
    cycles = XOFF_REQUEST_CYCLES + response_cycles + 2 * cable_cycles
    return int(-(-cycles * wire_bytes_per_cycle // 1))


def largest_response(budget_cells, priorities, max_frame, cable_cycles, wire_bytes_per_cycle):
    """Longest response delay in cycles whose headroom for every lossless priority fits budget_cells."""
    per_priority = budget_cells // priorities
    pairs = (per_priority - 2 * ceil_div(max_frame, CELL_BYTES)) // 2
    wire_bytes = pairs * PACKING_BYTES - PFC_WIRE_BYTES
    return int(wire_bytes / wire_bytes_per_cycle) - 2 * cable_cycles - XOFF_REQUEST_CYCLES


@dataclass
class Shadow:
    """One lossless queue's accounting and XOFF state on one bound of the release times."""
    floor_used: int = 0
    shared_used: int = 0
    hdrm_used: int = 0
    xoff: bool = False
    since: int = 0
    exit_cycle: int = 0
    entries: int = 0
    exits: int = 0

    @property
    def occupancy(self):
        return self.floor_used + self.shared_used + self.hdrm_used

    def release(self, count):
        for _ in range(count):
            if self.hdrm_used:
                self.hdrm_used -= 1
            elif self.shared_used:
                self.shared_used -= 1
            elif self.floor_used:
                self.floor_used -= 1


class XoffTiming:
    """One lossless queue's XOFF state cycle by cycle, with the lag between its counters and the state.

    Every cell above the floor is taken as passing the shared check, so a frame goes to headroom exactly when
    it finds the queue in XOFF. A charge is in the counters from the cycle after its decision and takes the
    queue into XOFF in the third cycle after it. The queue leaves in the cycle after one in which its counters
    meet the leave condition and no header event of the queue is decided, and it stays in XOFF when an entry
    and a leave fall in one cycle.
    """

    def __init__(self, floor, xoff, xon, occupancy=0, hdrm_used=0, xoff_state=False):
        self.floor = floor
        self.xoff_level = floor + xoff
        self.xon_level = floor + xon
        self.occupancy = occupancy
        self.hdrm_used = hdrm_used
        self.xoff = xoff_state
        self.cycle = 0
        self.landing = {}
        self.entering = set()
        self.leaving = False
        self.history = []

    def step(self, decision=None, releases=0):
        """Runs one cycle: releases read out of the buffer, and a header event decided with decision cells
        (0 for a frame that is dropped). Returns the state that decisions of this cycle read."""
        cycle = self.cycle
        if cycle in self.entering:
            self.xoff = True
        elif self.leaving:
            self.xoff = False
        self.entering.discard(cycle)
        state = self.xoff
        self.history.append(state)

        # releases come before the charge that lands in the same cycle
        for _ in range(releases):
            if self.hdrm_used:
                self.hdrm_used -= 1
            if self.occupancy:
                self.occupancy -= 1
        cells, headroom = self.landing.pop(cycle, (0, 0))
        self.occupancy += cells
        self.hdrm_used += headroom

        if decision:
            headroom = min(decision, max(self.occupancy + decision - self.floor, 0)) if state else 0
            self.landing[cycle + 1] = (decision, headroom)
            if headroom or self.occupancy + decision > self.xoff_level:
                self.entering.add(cycle + 3)
        self.leaving = (self.xoff and decision is None and not self.hdrm_used and
                        (self.occupancy < self.xon_level or self.occupancy == 0))
        self.cycle += 1
        return state

    def toggled(self):
        """Whether the state left XOFF and came back, the sequence that hysteresis exists to prevent."""
        left = False
        for before, after in zip(self.history, self.history[1:]):
            if before and not after:
                left = True
            elif left and after and not before:
                return True
        return False


@dataclass
class PendingCharge:
    """An admitted frame's charge, which the block applies at some cycle from earliest to deadline."""
    qid: int
    cells: int
    earliest: int = None
    deadline: int = None


@dataclass
class QueueTrack:
    readable: int = 0
    taken: int = 0
    early: int = 0
    crossings: list = field(default_factory=list)


class StagedModel(KpModel):
    """The model with cells released when the host output reads them, which the testbench reports.

    The block reads a cell out toward the host up to HOST_STAGE_CELLS cells before the host takes it, so a
    queue's occupancy lies between two bounds. The model's own queues follow the earliest release (low
    bound), and a shadow per queue follows release at the host's take (high bound). A queue is known to
    be in XOFF when the certain bound is, and known to be out of XOFF when the high bound is.

    The block charges a frame when its header cells have left the port's cell queue, at a cycle that the
    testbench bounds by an admission window. A third shadow per queue (certain bound) applies each charge
    when its window closes, and charges headroom only when it has held the queue in XOFF since the window
    opened, so it holds no more cells and no more headroom cells than the block.

    Carved packets are tracked apart from the others of their queue and their reads release the carve. The
    carve check reads the low bound of the carve, and carve_high follows the high bound. A carve decision
    that the two bounds would decide differently is listed in carve_undecided, since the block may have
    decided it either way.
    """

    def __init__(self, num_ports=1):
        self.tracks = {}
        self.high = {}
        self.transition_listener = None
        self.cycle = 0
        super().__init__(num_ports)

    def reset(self):
        super().reset()
        self.tracks = {(qid, carved): QueueTrack() for qid in range(8 * self.num_ports) for carved in (False, True)}
        self.unread = set()
        self.high = {qid: Shadow() for qid in range(8 * self.num_ports)}
        self.head = None
        self.parked = {prio: [] for prio in range(8)}
        self.certain = {qid: Shadow() for qid in range(8 * self.num_ports)}
        self.debt = {qid: 0 for qid in range(8 * self.num_ports)}
        self.pending_charges = []
        self.last_charge = None
        self.carve_high = [0] * self.num_ports
        self.carve_undecided = []

    def lossless(self, port, prio):
        return bool((self.port_cfg(port, regs.P_CFG) >> (8 + prio)) & 1)

    # admission, with the charge split kept for the high bound
    def _admit(self, port, hdr, aprio, cells, now_us, cycle=None):
        qid = 8 * port + aprio
        queue = self.queues[qid]
        floor_before = queue.floor_used
        outcome = super()._admit(port, hdr, aprio, cells, now_us, cycle)
        self.last_charge = None
        if outcome.carved:
            if self.carve_high[port] + cells > self.port_cfg(port, regs.P_CARVE):
                self.carve_undecided.append((port, self.cycle, self.carve_port_used[port] - cells,
                                             self.carve_high[port], cells))
            self.carve_high[port] += cells
        elif outcome.admitted:
            self._charge_high(port, aprio, cells, queue.floor_used - floor_before)
            self.last_charge = PendingCharge(qid, cells)
            self.pending_charges.append(self.last_charge)
        return outcome

    def _charge_high(self, port, prio, cells, low_floor):
        qid = 8 * port + prio
        high = self.high[qid]
        to_floor, rest = self.floor_split(high, port, prio, cells)
        shared_ok = self.shared_check(high, port, prio, rest)
        to_headroom = self.lossless(port, prio) and rest > 0 and (high.xoff or not shared_ok)
        if self.apply_charge(high, port, prio, to_floor, rest, to_headroom):
            self._set_high(qid, True)

    def _set_high(self, qid, state):
        high = self.high[qid]
        if high.xoff == state:
            return
        high.xoff = state
        high.since = self.cycle
        if state:
            high.entries += 1
        else:
            high.exits += 1
            high.exit_cycle = self.cycle
        if self.transition_listener is not None:
            self.transition_listener(qid, "high", state)

    # the certain bound
    def admission_window(self, charge, earliest, deadline):
        charge.earliest = earliest
        charge.deadline = deadline

    def settle_charges(self, cycle):
        """Applies the charges whose admission window has closed by cycle, in admission order."""
        waiting = []
        for charge in self.pending_charges:
            if charge.deadline is not None and charge.deadline <= cycle:
                self._charge_certain(charge)
            else:
                waiting.append(charge)
        self.pending_charges = waiting

    def _charge_certain(self, charge):
        qid = charge.qid
        port, prio = divmod(qid, 8)
        certain = self.certain[qid]

        # cells released before the charge was applied came out of it
        cancelled = min(self.debt[qid], charge.cells)
        self.debt[qid] -= cancelled
        cells = charge.cells - cancelled
        to_floor, rest = self.floor_split(certain, port, prio, cells)
        to_headroom = self.lossless(port, prio) and rest > 0 and certain.xoff and certain.since <= charge.earliest
        if self.apply_charge(certain, port, prio, to_floor, rest, to_headroom):
            self._set_certain(qid, True)

    def _release_certain(self, qid):
        certain = self.certain[qid]
        if not certain.occupancy:
            self.debt[qid] += 1
            return
        certain.release(1)
        port, prio = divmod(qid, 8)
        if certain.xoff and not certain.hdrm_used and self.below_xon(port, prio, certain.occupancy):
            self._set_certain(qid, False)

    def _set_certain(self, qid, state):
        certain = self.certain[qid]
        if certain.xoff == state:
            return
        certain.xoff = state
        certain.since = self.cycle

    def _set_xoff(self, queue, state):
        changed = queue.xoff != state
        super()._set_xoff(queue, state)
        if changed:
            queue.since = self.cycle
            if self.transition_listener is not None:
                self.transition_listener(8 * queue.port + queue.prio, "low", state)

    def _high_leave_check(self, qid):
        high = self.high[qid]
        port, prio = divmod(qid, 8)
        if high.xoff and not high.hdrm_used and self.below_xon(port, prio, high.occupancy):
            self._set_high(qid, False)

    def write(self, addr, value):
        super().write(addr, value)
        if regs.DRR_QUANTUM <= (addr & 0xFFFC) < regs.DRR_QUANTUM + 32 or (addr & 0xFFFC) == regs.STRICT_MASK:
            for prio in range(8):
                if self.served(prio):
                    for port, aprio, cells, carved in self.parked[prio]:
                        self._readable((8 * port + aprio, carved), cells)
                    self.parked[prio] = []
            self._sync_low()
        for port in range(self.num_ports):
            if (addr & 0xFFFC) == regs.port_reg(port, regs.P_CFG):
                for prio in range(8):
                    if not (value >> (8 + prio)) & 1:
                        self._set_high(8 * port + prio, False)
                        self._set_certain(8 * port + prio, False)

    # drop mode, entered when the block's watchdog is seen to fire
    def enter_drop_mode(self, port, prio):
        queue = self.queues[8 * port + prio]
        queue.drop_mode = True
        self._set_xoff(queue, False)
        self._set_high(8 * port + prio, False)
        self._set_certain(8 * port + prio, False)
        self.global_stats["STORM"] += 1
        self.int_status |= 1 << regs.INT_STORM

    def _release_carved(self, port, queue, cells):
        # surplus, rollback and undo leave both bounds at once
        super()._release_carved(port, queue, cells)
        self.carve_high[port] -= cells

    def _release_cell(self, port, queue):
        super()._release_cell(port, queue)
        self._release_certain(8 * port + queue.prio)
        self._drop_mode_end(8 * port + queue.prio)

    def _drop_mode_end(self, qid):
        queue = self.queues[qid]
        if queue.drop_mode and queue.pfc_occupancy == 0 and self.high[qid].occupancy == 0:
            queue.drop_mode = False

    # release points, reported by the testbench
    def served(self, qprio):
        """A scheduling priority with a quantum of 0 and no strict bit is never read."""
        strict = (self.regs[regs.STRICT_MASK] >> qprio) & 1
        return bool(strict or self.regs[regs.DRR_QUANTUM + 4 * qprio])

    def frame_readable(self, port, prio, qprio, cells, carved=False):
        """A forwarded frame has its last cell in the buffer, so the host output may read it."""
        if not self.served(qprio):
            self.parked[qprio].append((port, prio, cells, carved))
            return
        self._readable((8 * port + prio, carved), cells)
        self._sync_low()

    def _readable(self, key, cells):
        self.tracks[key].readable += cells
        self.unread.add(key)

    def set_head(self, head):
        """(qid, cells not yet taken, carved) of the packet at the host output, or None when none is shown."""
        # every other change of the stage syncs on its own, so an unchanged head releases nothing
        if head == self.head:
            return
        self.head = head
        self._sync_low()

    def cell_taken(self, port, prio, count=1, carved=False):
        """The host took count cells of a packet of queue (port, prio)."""
        qid = 8 * port + prio
        self.tracks[(qid, carved)].taken += count
        if carved:
            self.carve_high[port] -= count
            self._sync_low()
            return
        self.high[qid].release(count)
        self._high_leave_check(qid)
        self._sync_low()
        self._drop_mode_end(qid)

    def _sync_low(self):
        # the stage reads another track's cells only behind those of the packet at the host output
        if self.head is None:
            head_key, behind = None, HOST_STAGE_CELLS
        else:
            qid, remaining, carved = self.head
            head_key, behind = (qid, carved), max(HOST_STAGE_CELLS - remaining, 0)
        done = []
        for key in self.unread:
            track = self.tracks[key]
            budget = HOST_STAGE_CELLS if key == head_key else behind
            target = track.taken + min(budget, track.readable - track.taken)
            if target > track.early:
                qid, carved = key
                port = qid // 8
                queue = self.queues[qid]
                if carved:
                    super()._release_carved(port, queue, target - track.early)
                else:
                    for _ in range(target - track.early):
                        self._release_cell(port, queue)
                track.early = target
            if track.early == track.readable:
                done.append(key)
        self.unread.difference_update(done)

    def delivered(self, meta, cells_used):
        """Packet complete at the host; its cells were released as they were read."""
        self.buffered -= 1
        self.global_stats["HOST_PKTS"] += 1

    def receive(self, port, frame, fcs_error=False, now_us=0, in_progress=False, aborted=False, cycle=None,
                verdict_cycle=None):
        outcome = super().receive(port, frame, fcs_error, now_us, in_progress, aborted, cycle, verdict_cycle)
        if outcome.forwarded and not outcome.carved:
            surplus = outcome.charge - outcome.cells_used
            if surplus > 0:
                self.high[8 * port + outcome.meta.aprio].release(surplus)
        return outcome

    def reentry_by_charge(self, port, prio, cells):
        """Whether one frame's charge can take the queue back into XOFF right after it has left.

        A frame that finds the queue in XOFF has its charge in the counters before the queue can leave, so it
        never gives an exit. A frame decided after the exit finds at most FLOOR + XON - 1 cells (none when both
        are 0) and no headroom, and enters XOFF only when it crosses the threshold or may fail the shared check on either
        bound of the shared pool.
        """
        floor = self.queue_cfg(port, prio, regs.Q_FLOOR)
        xon = self.queue_cfg(port, prio, regs.Q_XON)
        if max(floor + xon - 1, 0) + cells > floor + self.queue_cfg(port, prio, regs.Q_XOFF):
            return True
        counts = Shadow(floor_used=floor, shared_used=max(xon - 1, 0))
        high_total = sum(high.shared_used for high in self.high.values())
        free = max(self.cfg(regs.SHARED_POOL) - high_total, 0)
        return not self.shared_check(counts, port, prio, cells) or cells > free

    # state as the block may hold it
    def known_xoff(self, port, prio):
        return self.certain[8 * port + prio].xoff

    def known_xon(self, port, prio):
        return not self.high[8 * port + prio].xoff

    def xoff_since(self, port, prio):
        return self.certain[8 * port + prio].since

    def last_change(self, port, prio):
        qid = 8 * port + prio
        return max(self.certain[qid].since, self.high[qid].since)
