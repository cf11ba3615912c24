import math
import os
import random
from bisect import bisect_left, bisect_right
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import packets, regs, watchdog
from kpmac import WIRE_OVERHEAD, FrameQueue, wire_record
from kprate import KINDS, QPNS, WIRE_100G, WIRE_25G, build_frame
from kprx import (ACTED, CONSUMED, DATA, DEFAULT_RATE, FCS, MAX_TIME, PFC_DST, PRIOS, RUNT, SETTLE, PfcRxEnv,
                  control_frame, mac_string, pause_bounds, pause_frame, pfc_frame, quantum, stored_rate,
                  stuck_bounds)

UNKNOWN_QPN = 0x000D07
PFC_DST_VALUE = 0x0180C2000001
WRONG_FIXED = ("01:80:c2:00:00:00", "01:80:c2:00:00:02", "01:80:c2:00:00:03", "ff:ff:ff:ff:ff:ff",
               "81:80:c2:00:00:01")
UNKNOWN_OPCODES = (0x0000, 0x0002, 0x0003, 0x0100, 0x0102, 0x0201, 0x1101, 0xFFFF)
# frames queued ahead on a port, enough for one-beat frames back to back between two looks
QUEUE_AHEAD = 8
LOOK_CYCLES = 4
# a burst of data frames at the full beat rate stays under these bytes, well inside the burst tolerance
DATA_BURST_BYTES = 2000
# PFC_RX_PAUSE is compared only when the port's tx_pause held still this long before the read
PAUSE_READ_MARGIN = 8
MAC_QUIET = 16
# a refresh is aimed only at a pause that ends this soon, so that the port idles little
REFRESH_REACH = 3000
# pauses are drawn to end by the last cycle of stimulus, and frames queued by then start within this many cycles
TAIL_CYCLES = 20000
# a rate write must leave every pause ending this long before the tail does, for the short stops of the timers
RATE_MARGIN = 2000
# the longest a port's rate stays at 1 when a write leaves the field at 0
RATE_DIP_CYCLES = 150
# the reset falls between these fractions of the stimulus
RESET_SPAN = (0.3, 0.6)


@dataclass
class Case:
    """Stimulus weights and the length of one case, in cycles of the MAC stimulus on each build."""
    cycles: dict
    data: float
    refresh: float
    enable_period: tuple
    mac_period: tuple
    align_period: tuple
    long_times: float
    gap_long: float
    port_period: tuple
    rate_period: tuple
    limit_period: tuple
    stuck_period: tuple


MIXED = Case(cycles={1: 60000, 4: 40000}, data=0.5, refresh=0.05, enable_period=(300, 3000),
             mac_period=(2000, 8000), align_period=(1500, 5000), long_times=0.1, gap_long=0.03,
             port_period=(3000, 10000), rate_period=(1000, 5000), limit_period=(1500, 6000),
             stuck_period=(400, 2000))
STORM = Case(cycles={1: 40000, 4: 30000}, data=0.15, refresh=0.15, enable_period=(80, 600),
             mac_period=(1500, 5000), align_period=(600, 2000), long_times=0.03, gap_long=0.01,
             port_period=(2000, 6000), rate_period=(300, 1500), limit_period=(500, 2500),
             stuck_period=(300, 1200))
LONG = Case(cycles={1: 125000, 4: 60000}, data=0.35, refresh=0.05, enable_period=(2000, 9000),
            mac_period=(4000, 15000), align_period=(3000, 9000), long_times=0.4, gap_long=0.1,
            port_period=(6000, 20000), rate_period=(3000, 12000), limit_period=(3000, 12000),
            stuck_period=(1000, 4000))


class PacedQueue(FrameQueue):
    """Frame queue that hands the driver each frame's own idle gap."""

    def __init__(self, driver, port):
        super().__init__(driver, port)
        self.gap = 0

    def __call__(self, port, cycle):
        record = super().__call__(port, cycle)
        if record is not None:
            self.gap = getattr(record, "gap", 0)
        return record


class Tally:
    """Counters of one port by the rules of the control frame table, from the frames as they were drawn."""

    def __init__(self):
        self.counts = {"RX_FRAMES": 0, "DROP_RUNT": 0, "DROP_FCS": 0, "PFC_RX_FRAMES": 0, "CTRL_DISCARD": 0}
        for prio in range(PRIOS):
            self.counts[f"PFC_RX_XOFF{prio}"] = 0

    def add(self, kind, enables=0, times=(), data_drop=None, enabled=True):
        if kind == DATA:
            # a data frame that starts on a disabled port is discarded without a count
            if not enabled:
                return
            self.counts["RX_FRAMES"] += 1
            if data_drop:
                self.counts[data_drop] += 1
        elif kind == RUNT:
            self.counts["DROP_RUNT"] += 1
        elif kind == FCS:
            self.counts["DROP_FCS"] += 1
        elif kind == CONSUMED:
            self.counts["CTRL_DISCARD"] += 1
        else:
            self.counts["PFC_RX_FRAMES"] += 1
            for prio in range(PRIOS):
                if enables >> prio & 1 and times[prio]:
                    self.counts[f"PFC_RX_XOFF{prio}"] += 1


class StuckCheck:
    """PFC_RX_STUCK of every port against the stuck watch bounds of the pauses seen on tx_pause.

    A pause is (port, prio, rise). Its bit may be set once, from the first cycle of stuck_bounds, and must have
    been set by a read that starts after the last. A W1C of the bit can meet a pause that may set it in the same
    cycles, so such a pause is excused from the second rule. Every rise of irq must fall where some pause may set
    its bit. A pause that ended before a read is judged by it for good, so later reads skip it."""

    def __init__(self, env):
        self.env = env
        self.num_ports = env.num_ports
        self.irq_rises = []
        self.irq_checked = 0
        self.sets = 0
        self.required = 0
        self.reset(0)
        cocotb.start_soon(self._irq())

    def reset(self, cycle):
        nic = self.env.nic
        self.epoch = cycle
        self.known = [[False] * PRIOS for _ in range(self.num_ports)]
        self.since = [[cycle] * PRIOS for _ in range(self.num_ports)]
        self.judged = [[bisect_left(nic.rises[port][prio], cycle) for prio in range(PRIOS)]
                       for port in range(self.num_ports)]
        self.done = set()
        self.excused = set()
        self.reported = set()

    async def _irq(self):
        while True:
            await RisingEdge(self.env.dut.irq)
            self.irq_rises.append(self.env.edge_index())

    def tick_div(self):
        return self.env.model.regs[regs.TICK_DIV]

    def pauses(self, port, prio, first=None):
        """(rise, fall) of the pauses of the bit from index first (the first not judged for good), fall None while
        it holds."""
        nic = self.env.nic
        rises = nic.rises[port][prio]
        falls = nic.falls[port][prio]
        found = []
        for rise in rises[self.judged[port][prio] if first is None else first:]:
            index = bisect_right(falls, rise)
            found.append((rise, falls[index] if index < len(falls) else None))
        return found

    def bounds(self, port, rise, fall):
        return stuck_bounds(rise, fall, self.env.rx.limits[port], self.tick_div())

    def error_once(self, key, text):
        if key not in self.reported:
            self.reported.add(key)
            self.env.error(text)

    def read(self, port, seen, first, last):
        """A read of the port's PFC_RX_STUCK whose address was taken from cycle first and whose data came by last."""
        for prio in range(PRIOS):
            pauses = self.pauses(port, prio)
            if seen >> prio & 1:
                if self.known[port][prio]:
                    continue
                self.known[port][prio] = True
                since = self.since[port][prio]
                owners = []
                for rise, fall in pauses:
                    key = (port, prio, rise)
                    may, _must = self.bounds(port, rise, fall)
                    if key in self.done or may is None or may > last or (fall is not None and fall + SETTLE < since):
                        continue
                    owners.append(key)
                if not owners:
                    self.error_once((port, prio, "set"), f"PFC_RX_STUCK port {port} priority {prio} read set in cycles "
                                    f"{first} to {last} with no pause past its limit that had not set it yet")
                else:
                    self.done.add(owners[-1])
                    self.sets += 1
            else:
                for rise, fall in pauses:
                    key = (port, prio, rise)
                    _may, must = self.bounds(port, rise, fall)
                    if key in self.done or key in self.excused or must is None or must >= first:
                        continue
                    self.error_once(key, f"PFC_RX_STUCK port {port} priority {prio} read clear in cycles {first} to "
                                    f"{last}, for a pause that rose in cycle {rise} and had to set it by cycle {must}")
            for rise, fall in pauses:
                if fall is None or fall + SETTLE >= first:
                    break
                self.judged[port][prio] += 1
                if self.bounds(port, rise, fall)[1] is not None:
                    self.required += 1

    def cleared(self, port, bits, last, bvalid):
        """A W1C of bits read set by cycle last, whose write had its bvalid in cycle bvalid."""
        for prio in range(PRIOS):
            if not bits >> prio & 1:
                continue
            self.known[port][prio] = False
            self.since[port][prio] = bvalid
            for rise, fall in self.pauses(port, prio):
                key = (port, prio, rise)
                may, _must = self.bounds(port, rise, fall)
                if key not in self.done and may is not None and may <= bvalid and (fall is None or
                                                                                    fall + SETTLE >= last):
                    self.excused.add(key)

    def check_irq(self):
        """Every rise of irq since the last look, against the pauses that may set their bit in its cycle."""
        nic = self.env.nic
        for cycle in self.irq_rises[self.irq_checked:]:
            self.irq_checked += 1
            if cycle < self.epoch:
                continue
            possible = False
            for port in range(self.num_ports):
                for prio in range(PRIOS):
                    # pauses do not overlap, so only the last two that rose by the cycle can hold it
                    count = bisect_right(nic.rises[port][prio], cycle + 1)
                    start = max(count - 2, bisect_left(nic.rises[port][prio], self.epoch))
                    for rise, fall in self.pauses(port, prio, start)[:count - start]:
                        may, must = self.bounds(port, rise, fall)
                        if may is None or may > cycle + 1 or (must is not None and cycle > must + 1):
                            continue
                        if fall is None or cycle <= fall + SETTLE + 1:
                            possible = True
            if not possible:
                self.env.error(f"irq rose in cycle {cycle} where no pause could set PFC_RX_STUCK")

    def unchecked(self):
        """Pauses with a bound by which their bit had to be set that no read has judged."""
        count = 0
        for port in range(self.num_ports):
            for prio in range(PRIOS):
                for rise, fall in self.pauses(port, prio):
                    key = (port, prio, rise)
                    if key not in self.done and key not in self.excused and self.bounds(port, rise, fall)[1]:
                        count += 1
        return count


class RandomRx:
    """One seeded case: random frames on every port, register writes during them, and the checks at the end."""

    def __init__(self, dut, name, case):
        self.dut = dut
        self.name = name
        self.case = case
        self.seed = cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.env = PfcRxEnv(dut, seed=self.seed)
        env = self.env
        self.num_ports = env.num_ports
        self.beat_bytes = env.driver.beat_bytes
        self.wire_rate = WIRE_100G if self.num_ports == 1 else WIRE_25G
        for port in range(self.num_ports):
            queue = PacedQueue(env.driver, port)
            env.mac_queues[port] = queue
            env.driver.set_source(port, queue)
            env.driver.gap[port] = lambda queue=queue: queue.gap
        env.keep_delivered = True
        self.stuck = StuckCheck(env)
        self.epoch = 0
        env.reset_listeners.append(self._reset)
        self.port_enables = []
        self.data_hold = [False] * self.num_ports
        self.reset_hold = False
        self.records = []
        self.control_bodies = set()
        self.kinds = {}
        self.index = 0
        self.debt = [0.0] * self.num_ports
        self.mac = [0] * self.num_ports
        self.mac_new = [None] * self.num_ports
        self.mac_old = [[] for _ in range(self.num_ports)]
        self.mac_used = {0}
        self.mac_hold = [False] * self.num_ports
        self.align_hold = False
        self.stop = None
        self.pause_end = None
        self.enable_bvalids = []
        self.writes = {"PFC_RX_EN": 0, "MAC": 0, "PFC_RX_PAUSE reads": 0, "aligned": 0, "PORT_EN": 0,
                       "PFC_RX_RATE": 0, "PFC_RX_RATE kept": 0, "PFC_RX_RATE to 1": 0, "PFC_RX_LIMIT": 0,
                       "PFC_RX_STUCK reads": 0, "resets": 0}

    # draws
    def draw_time(self, port):
        """A pause time weighted toward 0, 1 and small values; a long one only if it ends before the case does at
        the port's present rate."""
        rng = self.rng
        rate = self.env.rx.timers.rate[port]
        room = math.floor((self.stop - self.env.edge_index()) / quantum(rate)) - 1
        pick = rng.random()
        if pick < 0.25:
            time = 0
        elif pick < 0.35:
            time = 1
        elif pick < 0.65:
            time = rng.randint(2, 40)
        elif pick < 1 - self.case.long_times:
            time = rng.randint(41, 800)
        elif pick < 1 - self.case.long_times / 4:
            time = rng.randint(801, MAX_TIME - 1)
        else:
            time = MAX_TIME
        if time > room:
            time = rng.randint(0, max(min(room, 40), 0))
        return time

    def draw_enables(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.25:
            return 1 << rng.randrange(PRIOS)
        if pick < 0.4:
            return 0xFF
        if pick < 0.45:
            return 0
        if pick < 0.55:
            return rng.randint(0, 0xFF) << 8 | rng.choice((0, 0xFF))
        return rng.randint(0, 0xFFFF)

    def draw_times(self, port, enables):
        # times of priorities outside the vector are noise, 0xFFFF included, and must load nothing
        return [self.draw_time(port) if enables >> prio & 1 else self.rng.choice((0, 1, MAX_TIME, self.rng.randint(
            0, MAX_TIME))) for prio in range(PRIOS)]

    def own_dst(self, port):
        return mac_string(self.mac[port])

    def wrong_dst(self, port):
        """A destination that is neither the PFC address nor the port's address, old or about to be written.

        The zero address is always among the choices, because it never matches the port's address."""
        rng = self.rng
        avoid = {self.mac[port], PFC_DST_VALUE} - {0}
        if self.mac_new[port] is not None:
            avoid.add(self.mac_new[port])
        choices = [0] + [int.from_bytes(bytes.fromhex(text.replace(":", "")), "big") for text in WRONG_FIXED]
        choices += self.mac_old[port][-4:]
        choices += [self.mac[other] for other in range(self.num_ports) if other != port]
        choices.append(self.mac[port] ^ (1 << rng.randrange(48)))
        choices.append(rng.getrandbits(48))
        choices = [value for value in choices if value not in avoid]
        return mac_string(rng.choice(choices))

    def pfc_dst(self, port):
        if self.mac_hold[port] or not self.mac[port] or self.rng.random() < 0.6:
            return PFC_DST, False
        return self.own_dst(port), True

    def next_index(self):
        self.index += 1
        return self.index

    def data_frame(self, port):
        """A data frame with its intended counters: RoCEv2 and other frames of random sizes, a few with errors."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.35:
            length = rng.randint(64, 128)
        elif pick < 0.9:
            length = rng.randint(129, 1518)
        elif pick < 0.95:
            length = rng.randint(1519, 9216)
        else:
            length = rng.choice((64, 65, 127, 128, 129, 192))
        pick = rng.random()
        drop = None
        fcs_error = False
        if pick < 0.04:
            wire = packets.with_fcs(packets.raw_l2(rng.randint(20, 59), seed=self.next_index()))
            kind, drop = "data runt", "DROP_RUNT"
        elif pick < 0.08:
            wire = packets.with_fcs(packets.roce_sized(UNKNOWN_QPN, max(length, 80) - 4, psn=self.next_index()))
            kind = "roce unknown qp"
        elif pick < 0.12:
            wire = build_frame(rng.choice(KINDS), length, self.next_index(), rng)
            fcs_error, kind, drop = True, "data fcs", "DROP_FCS"
        elif pick < 0.18:
            times = [rng.randint(0, MAX_TIME) for _ in range(PRIOS)]
            wire = pfc_frame(times, enables=0xFF, tag=(rng.randint(0, 7), rng.randint(1, 4094)),
                             length=rng.choice((64, 64, 68, 128)))
            kind = "tagged 0x8808"
        else:
            shape = rng.choice(KINDS)
            wire = build_frame(shape, length, self.next_index(), rng)
            kind = shape[0]
        return wire, fcs_error, kind, DATA, drop

    def control(self, port):
        """A control frame with its class by the table: acted on, consumed, runt or FCS error."""
        rng = self.rng
        pick = rng.random()
        enables = 0
        times = ()
        fcs_error = False
        own = False
        if not self.mac[port] and rng.random() < 0.1:
            # frames to the zero address are drawn often while the port's own address is still zero
            enables = self.draw_enables()
            wire = pfc_frame(self.draw_times(port, enables), enables=enables, dst=mac_string(0))
            kind, row = "pfc zero address", CONSUMED
        elif pick < 0.55:
            enables = self.draw_enables()
            times = self.draw_times(port, enables)
            dst, own = self.pfc_dst(port)
            wire, kind, row = pfc_frame(times, enables=enables, dst=dst), "pfc", ACTED
        elif pick < 0.62:
            enables = self.draw_enables()
            wire = pfc_frame(self.draw_times(port, enables), enables=enables, dst=self.wrong_dst(port))
            kind, row = "pfc wrong address", CONSUMED
        elif pick < 0.68:
            dst, own = self.pfc_dst(port)
            wire = pfc_frame([rng.randint(1, 200)] * PRIOS, dst=dst, length=rng.choice((65, 68, 68, 72, 128)))
            kind, row = "pfc too long", CONSUMED
        elif pick < 0.75:
            dst, own = self.pfc_dst(port)
            wire = pause_frame(rng.choice((0, 1, rng.randint(0, MAX_TIME), MAX_TIME)), dst=dst)
            kind, row = "802.3x pause", CONSUMED
        elif pick < 0.82:
            dst, own = self.pfc_dst(port)
            payload = bytes(rng.getrandbits(8) for _ in range(18))
            wire = control_frame(rng.choice(UNKNOWN_OPCODES), payload, dst=dst,
                                 length=rng.choice((64, 64, 64, 100, 300)))
            kind, row = "unknown opcode", CONSUMED
        elif pick < 0.9:
            enables = self.draw_enables()
            dst, own = self.pfc_dst(port)
            fcs_error = rng.random() < 0.2
            wire = pfc_frame(self.draw_times(port, enables), enables=enables, dst=dst, length=rng.randint(18, 63),
                             bad_fcs=fcs_error)
            kind, row = "runt", RUNT
            enables = 0
        else:
            enables = self.draw_enables()
            dst, own = self.pfc_dst(port)
            wire = pfc_frame(self.draw_times(port, enables), enables=enables, dst=dst, bad_fcs=True,
                             length=rng.choice((64, 64, 64, 68)))
            fcs_error, kind, row = True, "pfc fcs error", FCS
            enables = 0
        return wire, fcs_error, kind, row, enables, times, own

    def data_gap(self, port, wire):
        """Idle cycles after a data frame that hold its port to the line rate, after a short burst at most."""
        beats = -(-len(wire) // self.beat_bytes)
        self.debt[port] += float((len(wire) + WIRE_OVERHEAD) / self.wire_rate) - beats
        if self.rng.random() < 0.4 and self.debt[port] * float(self.wire_rate) < DATA_BURST_BYTES:
            return 0
        gap = max(math.ceil(self.debt[port]), 0)
        self.debt[port] = 0.0
        return gap

    def draw_gap(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.65:
            return 0
        if pick < 0.85:
            return rng.randint(1, 3)
        if pick < 1 - self.case.gap_long:
            return rng.randint(4, 40)
        return rng.randint(100, 2000)

    # queueing
    def queue(self, port, wire, fcs_error, kind, row, enables=0, times=(), own=False, drop=None, gap=0,
              not_before=None):
        record = wire_record(wire, port, fcs_error)
        record.gap = gap
        record.not_before = not_before
        record.kind = kind
        record.row = row
        record.own = own
        record.enables = enables
        record.times = times
        record.drop = drop
        self.env.mac_queues[port].append(record)
        self.records.append(record)
        self.kinds[kind] = self.kinds.get(kind, 0) + 1
        if row != DATA:
            self.control_bodies.add(bytes(wire[:-4]))
        return record

    def queue_random(self, port):
        if self.rng.random() < self.case.data and not self.data_hold[port]:
            wire, fcs_error, kind, row, drop = self.data_frame(port)
            gap = self.data_gap(port, wire) + self.draw_gap()
            self.queue(port, wire, fcs_error, kind, row, drop=drop, gap=gap)
        else:
            wire, fcs_error, kind, row, enables, times, own = self.control(port)
            self.queue(port, wire, fcs_error, kind, row, enables, times, own, gap=self.draw_gap())

    async def refresh(self, port):
        """A PFC frame whose last beat lands within a few cycles of a running pause's end."""
        env = self.env
        queue = env.mac_queues[port]
        while not queue.idle():
            await ClockCycles(self.dut.clk, 2)
        now = env.edge_index()
        beats = -(-64 // self.beat_bytes)
        candidates = []
        for prio in range(PRIOS):
            load = env.rx.timers.last_load(port, prio)
            if load is None or not load.time:
                continue
            end = load.bounds()[0]
            if now + beats + 4 < end < now + REFRESH_REACH:
                candidates.append((prio, end))
        if not candidates:
            return False
        prio, end = self.rng.choice(candidates)
        enables = (1 << prio) | (self.draw_enables() & self.rng.choice((0, 0xFFFF)))
        times = self.draw_times(port, enables)
        if self.rng.random() < 0.8:
            times[prio] = max(times[prio], 1)
        dst, own = self.pfc_dst(port)
        start = end + self.rng.randint(-12, 12) - beats + 1
        self.queue(port, pfc_frame(times, enables=enables, dst=dst), False, "pfc refresh", ACTED, enables, times,
                   own, gap=self.draw_gap(), not_before=max(start, now + 2))
        return True

    async def feed(self, port):
        env = self.env
        queue = env.mac_queues[port]
        while env.edge_index() < self.stop:
            if self.align_hold or self.reset_hold or len(queue.frames) >= QUEUE_AHEAD:
                await ClockCycles(self.dut.clk, LOOK_CYCLES)
                continue
            if self.rng.random() < self.case.refresh / 4 and await self.refresh(port):
                continue
            self.queue_random(port)

    # register writes during the traffic, one at a time, so that each bvalid belongs to its write
    async def registers(self):
        env = self.env
        rng = self.rng
        case = self.case
        now = env.edge_index()
        due = {"enable": now + rng.randint(*case.enable_period), "mac": now + rng.randint(*case.mac_period),
               "read": now + rng.randint(200, 1500), "port": now + rng.randint(*case.port_period),
               "rate": now + rng.randint(*case.rate_period), "limit": now + rng.randint(*case.limit_period),
               "stuck": now + rng.randint(*case.stuck_period)}
        cycles = self.stop - now
        due["reset"] = now + rng.randint(int(RESET_SPAN[0] * cycles), int(RESET_SPAN[1] * cycles))
        if self.num_ports > 1:
            due["align"] = now + rng.randint(*case.align_period)
        while env.edge_index() < self.stop:
            action, cycle = min(due.items(), key=lambda item: item[1])
            now = env.edge_index()
            if cycle > now:
                await ClockCycles(self.dut.clk, cycle - now)
            if env.edge_index() >= self.stop:
                break
            port = rng.randrange(self.num_ports)
            if action == "port":
                await self.write_port_enable(port)
                due[action] = env.edge_index() + rng.randint(*case.port_period)
            elif action == "rate":
                await self.write_rate(port)
                due[action] = env.edge_index() + rng.randint(*case.rate_period)
            elif action == "limit":
                await self.write_limit(port)
                due[action] = env.edge_index() + rng.randint(*case.limit_period)
            elif action == "stuck":
                await self.read_stuck()
                due[action] = env.edge_index() + rng.randint(*case.stuck_period)
            elif action == "reset":
                await self.reset()
                del due[action]
            elif action == "enable":
                value = rng.choice((0xFF, 0xFF, 0x00, rng.randint(0, 0xFF), rng.randint(0, 0xFFFFFFFF)))
                self.enable_bvalids.append(await env.rx.write_enable(port, value))
                self.writes["PFC_RX_EN"] += 1
                due[action] = env.edge_index() + rng.randint(*case.enable_period)
            elif action == "mac":
                await self.write_mac(port)
                due[action] = env.edge_index() + rng.randint(*case.mac_period)
            elif action == "read":
                await self.read_pause(port)
                due[action] = env.edge_index() + rng.randint(200, 1500)
            else:
                await self.aligned()
                due[action] = env.edge_index() + rng.randint(*case.align_period)

    def own_pending(self, port):
        queue = self.env.mac_queues[port]
        active = self.env.driver.ports[port].frame
        return any(record.own for record in queue.frames) or (active is not None and active.own)

    async def write_mac(self, port):
        """A new address for the port, written while no frame to its own address is on the way.

        The specification does not say when a frame's destination is compared with MAC_HI and MAC_LO, so no
        frame to the old or the new address is in flight around the two writes."""
        env = self.env
        rng = self.rng
        new = rng.getrandbits(48) & ~(1 << 40)
        while new in self.mac_used:
            new = rng.getrandbits(48) & ~(1 << 40)
        self.mac_used.add(new)
        self.mac_new[port] = new
        self.mac_hold[port] = True
        while self.own_pending(port):
            await ClockCycles(self.dut.clk, LOOK_CYCLES)
        await ClockCycles(self.dut.clk, MAC_QUIET)
        high = new >> 32
        if rng.random() < 0.3:
            high |= rng.getrandbits(16) << 16
        await env.write(regs.port_reg(port, regs.P_MAC_LO), new & 0xFFFFFFFF)
        await env.write(regs.port_reg(port, regs.P_MAC_HI), high)
        await ClockCycles(self.dut.clk, MAC_QUIET)
        self.mac_old[port].append(self.mac[port])
        self.mac[port] = new
        self.mac_new[port] = None
        self.mac_hold[port] = False
        self.writes["MAC"] += 1

    def data_pending(self, port):
        queue = self.env.mac_queues[port]
        active = self.env.driver.ports[port].frame
        return any(record.row == DATA for record in queue.frames) or (active is not None and active.row == DATA)

    async def write_port_enable(self, port):
        """The port's bit of CTRL.PORT_EN turned over while no data frame of the port starts, so that each data
        frame starts wholly before or after the write. Control frames go on meanwhile."""
        env = self.env
        self.data_hold[port] = True
        while self.data_pending(port):
            await ClockCycles(self.dut.clk, LOOK_CYCLES)
        await ClockCycles(self.dut.clk, MAC_QUIET)
        await env.enable(env.enabled_ports ^ (1 << port))
        self.port_enables.append((env.rx.last_bvalid, env.enabled_ports))
        await ClockCycles(self.dut.clk, MAC_QUIET)
        self.data_hold[port] = False
        self.writes["PORT_EN"] += 1

    def enabled_at(self, port, cycle):
        mask = 0
        for bvalid, value in self.port_enables:
            if bvalid <= cycle:
                mask = value
        return bool(mask >> port & 1)

    def rate_fits(self, port, value):
        """Whether every pause of the port, running or queued, still ends inside the tail with the rate at value
        from now on; a queued frame is taken to be accepted after every frame ahead of it, each with its gap."""
        env = self.env
        now = env.edge_index()
        schedule = env.rx.timers.rates[port].copy()
        schedule.set(now + 1, stored_rate(value))
        last = self.pause_end - RATE_MARGIN
        for prio in range(PRIOS):
            load = env.rx.timers.last_load(port, prio)
            if load is not None and load.time and pause_bounds(load.cycle, load.time, schedule)[1] > last:
                return False
        active = env.driver.ports[port].frame
        ahead = now
        for record in ([active] if active is not None else []) + list(env.mac_queues[port].frames):
            ahead = max(ahead, record.not_before or 0) + env.driver.beats(record) + record.gap + 1
            if record.row != ACTED:
                continue
            for prio in range(PRIOS):
                time = record.times[prio]
                if record.enables >> prio & 1 and time and pause_bounds(ahead, time, schedule)[1] > last:
                    return False
        return True

    async def write_rate(self, port):
        """PFC_RX_RATE of the port: a drawn value where every pause still ends in time, else the present one, and
        at times a value that leaves the field at 0, written back after a few cycles."""
        env = self.env
        rng = self.rng
        present = env.rx.timers.rate[port]
        if rng.random() < 0.15:
            await env.rx.write_rate(port, rng.choice((0, rng.getrandbits(15) << 17)))
            await ClockCycles(self.dut.clk, rng.randint(1, RATE_DIP_CYCLES))
            await env.rx.write_rate(port, present)
            self.writes["PFC_RX_RATE to 1"] += 1
            return
        reset = DEFAULT_RATE[self.num_ports]
        value = rng.choice((reset, reset // 2, reset // 4, 0x1FFFF, rng.randint(reset // 4, 0x1FFFF)))
        if rng.random() < 0.2:
            value |= rng.getrandbits(15) << 17
        if not self.rate_fits(port, value):
            value = present
            self.writes["PFC_RX_RATE kept"] += 1
        await env.rx.write_rate(port, value)
        self.writes["PFC_RX_RATE"] += 1

    async def write_limit(self, port):
        rng = self.rng
        pick = rng.random()
        if pick < 0.25:
            value = 0
        elif pick < 0.7:
            value = rng.randint(1, 4)
        elif pick < 0.85:
            value = rng.randint(5, 60)
        elif pick < 0.93:
            value = 0xFFFF
        else:
            value = rng.getrandbits(32)
        await self.env.rx.write_limit(port, value)
        self.writes["PFC_RX_LIMIT"] += 1

    async def read_stuck(self):
        """PFC_RX_STUCK of every port against the stuck watch, the bits found set cleared, then INT_STATUS."""
        env = self.env
        stuck = self.stuck
        stuck.check_irq()
        found = False
        for port in range(self.num_ports):
            addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)
            first = env.edge_index() + 1
            seen = await env.read(addr)
            last = env.edge_index()
            stuck.read(port, seen, first, last)
            self.writes["PFC_RX_STUCK reads"] += 1
            if seen:
                found = True
                for prio in range(PRIOS):
                    if seen >> prio & 1:
                        env.model.pfc_rx_stuck(port, prio)
                await env.write(addr, seen)
                stuck.cleared(port, seen, last, env.rx.last_bvalid)
        if found or int(self.dut.irq.value):
            await env.write(regs.INT_STATUS, 1 << regs.INT_PFC_RX_STUCK)

    async def bring_up(self):
        """Reset, the registers of the case and the QPs; the port enable is kept from the write's bvalid."""
        env = self.env
        rng = self.rng
        port_regs = {regs.P_CFG: rng.randrange(PRIOS) << 1}
        await env.bring_up(enables=rng.choice((0xFF, rng.randint(1, 0xFF))), port_regs=port_regs,
                           global_regs={regs.INT_ENABLE: 1 << regs.INT_PFC_RX_STUCK})
        self.port_enables.append((env.rx.last_bvalid, env.enabled_ports))
        for qpn in QPNS:
            await env.qp_install(qpn)

    def _reset(self, cycle):
        self.epoch = cycle
        self.stuck.reset(cycle)

    async def reset(self):
        """A reset in mid-pause: the frames and the host drained first, the counters of the frames since the last
        reset checked, then a PFC frame on every port and the reset while its pauses run, then the bring-up again."""
        env = self.env
        rng = self.rng
        self.reset_hold = True
        while any(not queue.idle() for queue in env.mac_queues) or any(self.mac_hold):
            await ClockCycles(self.dut.clk, LOOK_CYCLES)
        await env.drain()
        await self.check_counts()
        await self.read_stuck()
        records = []
        for port in range(self.num_ports):
            times = [rng.randint(100, 400) for _ in range(PRIOS)]
            records.append(self.queue(port, pfc_frame(times), False, "pfc before reset", ACTED, 0xFF, times))
        while any(record.end_cycle is None for record in records):
            await ClockCycles(self.dut.clk, 1)
        await ClockCycles(self.dut.clk, rng.randint(2 * SETTLE, 100))

        # The reset starts at an edge, because between edges the NIC transmit monitor would judge the cycle under
        # way by the cleared timers before the reset has reached tx_pause.
        await RisingEdge(self.dut.clk)
        env.log.info("%s: reset in cycle %d with tx_pause 0x%x; %d pauses whose stuck bound lies after the last "
                     "read of PFC_RX_STUCK are left unjudged", self.name, env.edge_index() + 1,
                     int(self.dut.tx_pause.value), self.stuck.unchecked())
        self.mac = [0] * self.num_ports
        self.mac_new = [None] * self.num_ports
        await self.bring_up()
        self.reset_hold = False
        self.writes["resets"] += 1

    async def read_pause(self, port):
        """PFC_RX_PAUSE against tx_pause, where the port's bits held still around the read."""
        env = self.env
        nic = env.nic
        start = env.edge_index()
        seen = await env.read(regs.port_reg(port, regs.P_PFC_RX_PAUSE))
        end = env.edge_index()
        changes = [bits[-1] for prio in range(PRIOS) for bits in (nic.rises[port][prio], nic.falls[port][prio])
                   if bits]
        if changes and max(changes) > start - PAUSE_READ_MARGIN:
            return
        held = int(self.dut.tx_pause.value) >> (8 * port) & 0xFF
        if held != nic.port_bits(port):
            return
        self.writes["PFC_RX_PAUSE reads"] += 1
        if seen != held:
            env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x} in cycles {start} to {end}, tx_pause held "
                      f"0x{held:02x} from cycle {start - PAUSE_READ_MARGIN}")

    def wire_busy(self):
        now = self.env.edge_index()
        return any(free is not None and math.ceil(free) > now for free in self.env.driver.wire_free)

    async def aligned(self):
        """Frames of one length on every port from one cycle, so that their last beats meet."""
        env = self.env
        rng = self.rng
        self.align_hold = True
        while any(not queue.idle() for queue in env.mac_queues) or any(self.mac_hold) or self.wire_busy():
            await ClockCycles(self.dut.clk, LOOK_CYCLES)
        start = env.edge_index() + 4
        slots = []
        for slot in range(rng.randint(1, 6)):
            row = []
            for port in range(self.num_ports):
                if rng.random() < 0.2:
                    wire = build_frame(KINDS[-1], 64, self.next_index(), rng)
                    record = self.queue(port, wire, False, "raw", DATA)
                else:
                    wire, fcs_error, kind, control_row, enables, times, own = self.control(port)
                    if len(wire) != 64:
                        enables = self.draw_enables()
                        times = self.draw_times(port, enables)
                        dst, own = self.pfc_dst(port)
                        wire, fcs_error, kind, control_row = pfc_frame(times, enables=enables, dst=dst), False, \
                            "pfc", ACTED
                    record = self.queue(port, wire, fcs_error, kind, control_row, enables, times, own)
                record.not_before = start if slot == 0 else None
                row.append(record)
            slots.append(row)
        self.align_hold = False
        while any(record.end_cycle is None for row in slots for record in row):
            await ClockCycles(self.dut.clk, LOOK_CYCLES)
        for row in slots:
            ends = {record.end_cycle for record in row}
            if len(ends) != 1:
                env.error(f"frames meant to end together ended in cycles {sorted(ends)}")
        self.writes["aligned"] += len(slots)

    # checks at a reset and at the end
    def tally(self, port):
        """The port's counters by the frames drawn that started since the last reset."""
        counts = Tally()
        for record in self.records:
            if record.port != port or record.start_cycle is None or record.start_cycle < self.epoch:
                continue
            counts.add(record.row, record.enables, record.times, record.drop,
                       self.enabled_at(port, record.start_cycle))
        return counts.counts

    async def check_counts(self):
        env = self.env
        for port in range(self.num_ports):
            counts = self.tally(port)
            for name, value in counts.items():
                seen = await env.read64(regs.port_stat(port, name))
                if seen != value:
                    env.error(f"port {port} {name}: read {seen}, {value} by the frames drawn since cycle {self.epoch}")
            env.log.info("port %d counters by the frames drawn since cycle %d: %s", port, self.epoch, counts)

    async def check_tally(self):
        env = self.env
        unseen = sum(1 for record in self.records if record.outcome is None)
        if unseen:
            env.error(f"{unseen} frames never reached the model")
        for record in self.records:
            control = getattr(record.outcome, "control", None)
            kind = DATA if control is None else control.kind
            if kind != record.row:
                env.error(f"port {record.port} {record.kind} frame drawn as {record.row}, the model has {kind}")
        await self.check_counts()
        forwarded = sum(1 for record in self.records if record.outcome is not None and record.outcome.forwarded)
        if env.received != forwarded:
            env.error(f"{env.received} packets at the host, the model forwarded {forwarded}")
        leaked = sum(1 for _meta, data in env.delivered if data in self.control_bodies)
        if leaked:
            env.error(f"{leaked} control frames reached the host")

    async def check_quiet(self):
        env = self.env
        if int(self.dut.tx_pause.value):
            env.error(f"tx_pause 0x{int(self.dut.tx_pause.value):x} after every pause has run out")
        await self.read_stuck()
        for port in range(self.num_ports):
            paused = await env.read(regs.port_reg(port, regs.P_PFC_RX_PAUSE))
            stuck = await env.read(regs.port_reg(port, regs.P_PFC_RX_STUCK))
            if paused or stuck:
                env.error(f"port {port}: PFC_RX_PAUSE 0x{paused:02x} and PFC_RX_STUCK 0x{stuck:02x} at the end")
        if await env.read(regs.INT_STATUS) >> regs.INT_PFC_RX_STUCK & 1:
            env.error("INT_STATUS shows PFC_RX_STUCK after every set bit was read and cleared")

    def stimulus_figures(self):
        """How much of the hard stimulus the seed gave: load times, frames back to back and frames that met."""
        env = self.env
        times = {"0": 0, "1": 0, "2 to 40": 0, "above 40": 0, "0xFFFF": 0}
        for _port, _accept, control in env.rx.acted:
            for prio in range(PRIOS):
                if not control.enables >> prio & 1:
                    continue
                time = control.times[prio]
                key = "0xFFFF" if time == MAX_TIME else str(time) if time < 2 else "2 to 40" if time <= 40 else \
                    "above 40"
                times[key] += 1
        started = sorted((record.port, record.start_cycle, record.end_cycle, record.row) for record in self.records
                         if record.start_cycle is not None)
        back_to_back = sum(1 for before, after in zip(started, started[1:])
                           if before[0] == after[0] and after[1] == before[2] + 1 and ACTED in (before[3], after[3]))
        ends = {}
        for record in self.records:
            if record.row != DATA and record.end_cycle is not None:
                ends.setdefault(record.end_cycle, set()).add(record.port)
        met = sum(1 for ports in ends.values() if len(ports) > 1)
        acted_cycles = {accept for _port, accept, _control in env.rx.acted}
        meeting = sum(1 for cycle in self.enable_bvalids if any(cycle - SETTLE <= accept <= cycle + SETTLE
                                                                 for accept in acted_cycles))
        return {"load times": times, "acted frames back to back with another": back_to_back,
                "cycles with control frames ending on several ports": met,
                "PFC_RX_EN writes within 8 cycles of an acted-on frame": meeting}

    async def run(self):
        env = self.env
        cycles = self.case.cycles[self.num_ports]
        env.log.info("%s: seed %d (run seed %s), %d cycles of stimulus", self.name, self.seed,
                     os.environ.get("COCOTB_RANDOM_SEED", "unset"), cycles)
        await self.bring_up()
        start = env.edge_index()
        self.stop = start + cycles
        self.pause_end = self.stop + TAIL_CYCLES
        feeds = [cocotb.start_soon(self.feed(port)) for port in range(self.num_ports)]
        await self.registers()
        for feed in feeds:
            await feed
        await env.wait_mac()
        await env.rx.wait_idle(limit=self.pause_end - env.edge_index() + 4 * SETTLE)
        await env.drain()
        await self.check_quiet()
        await self.check_tally()
        await env.finish_rx()
        nic = env.nic
        rises = sum(len(bits) for port in nic.rises for bits in port)
        env.log.info("%s: %d frames by kind %s; %d loads of the timers, %d rises of tx_pause, checked to cycle %d "
                     "with %d violations; register events %s; %d PFC_RX_STUCK bits set, %d pauses judged that had to "
                     "set one, %d irq rises; %d packets at the host", self.name, len(self.records),
                     dict(sorted(self.kinds.items())), len(env.rx.acted), rises, nic.checked, nic.violations,
                     self.writes, self.stuck.sets, self.stuck.required, len(self.stuck.irq_rises), env.received)
        env.log.info("%s: %s", self.name, self.stimulus_figures())
        if not rises:
            env.error("no bit of tx_pause rose in the case")
        env.check()


async def random_case(dut, name, case):
    test = RandomRx(dut, name, case)
    cycles = case.cycles[test.num_ports]
    await watchdog(test.run(), cycles + TAIL_CYCLES + 80000)


@cocotb.test()
async def mixed_random(dut):
    """Data and control frames of every class on every port with PFC_RX_EN, MAC address, port enable, PFC_RX_RATE
    and PFC_RX_LIMIT writes and a reset among them."""
    await random_case(dut, "mixed_random", MIXED)


@cocotb.test()
async def control_storm_random(dut):
    """Mostly control frames back to back, many refreshes near expiry and frequent PFC_RX_EN writes."""
    await random_case(dut, "control_storm_random", STORM)


@cocotb.test()
async def long_pause_random(dut):
    """Longer pauses, 0xFFFF where the case is long enough for it to run out, and longer gaps."""
    await random_case(dut, "long_pause_random", LONG)
