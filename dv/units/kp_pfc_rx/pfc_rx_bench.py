"""Stimulus, traces and the pause timer rules of PFC reception."""

import os
import random
import sys
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from kpmodel.pfcrx import SETTLE, pause_bounds  # noqa: E402
from units.bench_reset import fall_reset  # noqa: E402

CLOCK_PERIOD_PS = 3000
PRIOS = 8
TIME_W = 16
PE_W = 136
PE_TIME_LSB = 8
QUANTUM = 131072
RATE_KP1 = 76800
RATE_KP4 = 19200

# The unit samples ig_pause_valid at edge A + 2 for a frame accepted at edge A,
# because kp_ingress sets the event by edge A + 1.
EVENT_LAG = 2
# the register block sets PFC_RX_STUCK in the cycle after pr_stuck
STUCK_STATUS_LAG = 1
# a trace is numbered by the edge that sets a value, one before the cycle in which the value holds, so the
# bounds are the model's with that offset
EDGE_OFFSET = -1
EDGE_SETTLE = SETTLE + EDGE_OFFSET


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


@dataclass
class PauseEvent:
    port: int
    edge: int
    enable: int
    times: list
    rate: int

    @property
    def accept(self):
        return self.edge - EVENT_LAG

    def bounds(self, prio):
        """Last edge that must set the bit high and first that must set it low, from the model."""
        return pause_bounds(self.accept, self.times[prio], self.rate, EDGE_OFFSET)


class PfcRxBench:
    def __init__(self, dut):
        self.dut = dut
        self.num_ports = int(dut.NUM_PORTS.value)
        default_rate = RATE_KP1 if self.num_ports == 1 else RATE_KP4
        self.rate = [default_rate] * self.num_ports
        self.limit = [0] * self.num_ports
        self.en = [0xFF] * self.num_ports
        self.cycle = 0
        self.events = []
        self.pending = {}
        self.tick_div = 0
        self.tick_phase = 0
        self.reset_edges = set()
        self.pause_trace = {}
        self.en_trace = {}
        self.busy_trace = {}
        self.xoff_trace = {}
        self.stuck_trace = {}
        self.valid_trace = {}
        self.config = None
        self.en_word = None
        self.driven = None

    async def start(self):
        dut = self.dut
        dut.scan_en.value = 0
        dut.ig_pause_valid.value = 0
        dut.ig_pause_event.value = 0
        dut.cs_tick.value = 0
        self.apply_config()
        for edge in range(4):
            self.en_trace[edge] = pack(self.en, PRIOS)
        await fall_reset(dut.clk, dut.rst_n)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await self.reset(3)
        cocotb.start_soon(self.run())
        await self.wait(2)

    async def reset(self, cycles):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def apply_config(self):
        # the lists are packed and written again only when one of them has changed
        config = (tuple(self.en), tuple(self.rate), tuple(self.limit))
        if config == self.config:
            return
        dut = self.dut
        self.config = config
        self.en_word = pack(self.en, PRIOS)
        dut.cs_pfc_rx_en.value = self.en_word
        dut.cs_pfc_rx_rate.value = pack(self.rate, 17)
        dut.cs_pfc_rx_limit.value = pack(self.limit, 16)

    def quantum(self, port):
        return QUANTUM / self.rate[port]

    async def run(self):
        """Samples every cycle after the edge and drives the inputs of the next edge."""
        dut = self.dut
        rising, falling, read_only = RisingEdge(dut.clk), FallingEdge(dut.clk), ReadOnly()
        rst_n, tx_pause, busy, xoff, stuck, valid = (dut.rst_n, dut.tx_pause, dut.pr_busy, dut.pr_ev_xoff,
                                                     dut.pr_stuck, dut.ig_pause_valid)
        while True:
            await rising
            await read_only
            self.cycle += 1
            k = self.cycle
            if not int(rst_n.value):
                self.reset_edges.add(k)
            self.pause_trace[k] = int(tx_pause.value)
            self.busy_trace[k] = int(busy.value)
            self.xoff_trace[k] = int(xoff.value)
            self.stuck_trace[k] = int(stuck.value)
            self.valid_trace[k] = int(valid.value)
            await falling
            self.drive(k + 1)

    def drive(self, edge):
        dut = self.dut
        valid = 0
        record = 0
        for event in self.pending.pop(edge, []):
            valid |= 1 << event.port
            word = event.enable | (pack(event.times, TIME_W) << PE_TIME_LSB)
            record |= word << (event.port * PE_W)
            self.events.append(event)
        tick = 0
        if self.tick_div:
            tick = int((edge - self.tick_phase) % self.tick_div == 0)
        # only this method drives these inputs after start, so an unchanged value is not written again
        inputs = (valid, record, tick)
        if inputs != self.driven:
            dut.ig_pause_valid.value = valid
            dut.ig_pause_event.value = record
            dut.cs_tick.value = tick
            self.driven = inputs
        self.apply_config()
        self.en_trace[edge] = self.en_word

    def send(self, port, enable, times, edge=None):
        """A pause event that the unit samples at the given edge; returns the event."""
        if edge is None:
            edge = self.cycle + 2
        assert edge > self.cycle + 1, "an event must be scheduled before its drive cycle"
        if isinstance(times, int):
            times = [times] * PRIOS
        event = PauseEvent(port, edge, enable, list(times), self.rate[port])
        slot = self.pending.setdefault(edge, [])
        assert all(other.port != port for other in slot), "one event a port a cycle"
        slot.append(event)
        return event

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    def pause(self, k, port, prio):
        return (self.pause_trace[k] >> (port * PRIOS + prio)) & 1

    def enabled(self, k, port, prio):
        return (self.en_trace[k] >> (port * PRIOS + prio)) & 1

    def expected(self, port, prio, first, last):
        """Per edge, 1 where the rules require the bit high, 0 low, None free.

        The bounds are the model's pause bounds with the priority enabled throughout,
        taken one edge earlier (EDGE_OFFSET): high from edge A + 7 to A + T x Q, low from
        A + (T + 1) x Q + 7, low from A + 7 for a time of 0, and a later frame replaces the
        bounds from its own cycle A. The high bound is thereby one edge stricter than the
        top's. An enable bit low at edges k - 1 and k requires the bit low. Nothing is
        required before the first event after a reset, except low.
        """
        mine = [event for event in self.events if (event.enable >> prio) & 1 and event.port == port]
        want = {}
        index = 0
        current = None
        bounds = None
        last_reset = max([r for r in self.reset_edges if r < first], default=-1)
        for k in range(first, last + 1):
            if k in self.reset_edges:
                current = None
                last_reset = k
                want[k] = 0
                continue
            while index < len(mine) and mine[index].accept <= k:
                event = mine[index]
                index += 1
                if event.edge <= last_reset or any(event.accept <= r <= event.edge for r in self.reset_edges):
                    continue
                current = event
                bounds = event.bounds(prio)
            value = 0
            if current is not None:
                time = current.times[prio]
                a = current.accept
                if time == 0:
                    value = 0 if k >= a + EDGE_SETTLE else None
                elif a + EDGE_SETTLE <= k <= bounds[0]:
                    value = 1
                elif k >= bounds[1]:
                    value = 0
                else:
                    value = None
            if not self.enabled(k, port, prio) and not self.enabled(k - 1, port, prio):
                value = 0
            elif value == 1 and not (self.enabled(k, port, prio) and self.enabled(k - 1, port, prio)):
                value = None
            want[k] = value
        return want

    def check(self, first=None, last=None, ports=None):
        """Checks tx_pause, pr_busy and pr_ev_xoff against the rules over a span of edges."""
        first = 3 if first is None else first
        last = self.cycle if last is None else last
        ports = range(self.num_ports) if ports is None else ports
        for port in ports:
            for prio in range(PRIOS):
                want = self.expected(port, prio, first - 1, last)
                for k in range(first, last + 1):
                    got = self.pause(k, port, prio)
                    if want[k] is not None:
                        assert got == want[k], (
                            f"port {port} priority {prio}: tx_pause {got} at edge {k}, rules say {want[k]}"
                        )
            self.check_no_dip(port, first, last)
            self.check_busy(port, first, last)
            self.check_xoff_events(port, first, last)

    def check_no_dip(self, port, first, last):
        """A load with a time never lets a paused priority fall before its new bound ends.

        The span of a load ends at the next load of the priority, a reset, or an enable bit
        that goes low.
        """
        for prio in range(PRIOS):
            mine = [event for event in self.events if event.port == port and (event.enable >> prio) & 1]
            for index, event in enumerate(mine):
                time = event.times[prio]
                if time == 0:
                    continue
                end = min(event.bounds(prio)[0], last)
                if index + 1 < len(mine):
                    end = min(end, mine[index + 1].edge - 1)
                for k in range(max(event.edge, first), end + 1):
                    if k in self.reset_edges or not self.enabled(k, port, prio):
                        break
                    if k == event.edge:
                        continue
                    assert not (self.pause(k - 1, port, prio) and not self.pause(k, port, prio)), (
                        f"port {port} priority {prio}: tx_pause fell at edge {k} after a load at edge {event.edge}"
                    )

    def check_busy(self, port, first, last):
        """pr_busy is high with an event and at every edge at which a timer must run,
        whatever the enables; a later load of the priority ends the span of the earlier one."""
        for event in self.events:
            if event.port == port and first <= event.edge <= last:
                assert (self.busy_trace[event.edge] >> port) & 1, f"port {port}: pr_busy low with an event"
        for prio in range(PRIOS):
            mine = [event for event in self.events if event.port == port and (event.enable >> prio) & 1]
            for index, event in enumerate(mine):
                end = min(event.bounds(prio)[0], last)
                if index + 1 < len(mine):
                    end = min(end, mine[index + 1].edge - 1)
                for k in range(max(event.edge, first), end + 1):
                    if k in self.reset_edges:
                        break
                    assert (self.busy_trace[k] >> port) & 1, (
                        f"port {port}: pr_busy low at edge {k} with the timer of priority {prio} running"
                    )

    def check_xoff_events(self, port, first, last):
        """One pr_ev_xoff pulse per enabled priority with a time above zero, by edge A + 3."""
        for prio in range(PRIOS):
            bit = port * PRIOS + prio
            pulses = [k for k in range(first, last + 1) if (self.xoff_trace[k] >> bit) & 1]
            wanted = [
                event.edge
                for event in self.events
                if event.port == port and (event.enable >> prio) & 1 and event.times[prio] > 0
                and first <= event.edge and event.edge + 1 <= last
            ]
            assert len(pulses) == len(wanted), (
                f"port {port} priority {prio}: {len(pulses)} xoff events for {len(wanted)} frames"
            )
            for pulse, edge in zip(pulses, wanted):
                assert edge <= pulse <= edge + 1, f"port {port} priority {prio}: xoff event at {pulse}, frame at {edge}"

    def rising_edges(self, port, prio, first, last):
        return [k for k in range(first, last + 1) if self.pause(k, port, prio) and not self.pause(k - 1, port, prio)]

    def stuck_edges(self, port, prio, first, last):
        bit = port * PRIOS + prio
        return [k for k in range(first, last + 1) if (self.stuck_trace[k] >> bit) & 1]

    def random_times(self, high):
        return [random.choice([0, 1, 2, random.randint(0, high)]) for _ in range(PRIOS)]
