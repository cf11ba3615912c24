"""PFC reception in the top-level testbench: control frames, the pause timer bounds and the NIC transmit side.

Frames
    pfc_frame(times, enables=None, dst=PFC_DST, src=PARTNER_MAC, opcode=OP_PFC, length=64, tag=None,
    bad_fcs=False) gives the bytes that the MAC driver sends, FCS included. times is a dict {prio: time} or
    eight times, priority 0 first, and enables the 16-bit class-enable vector (by default the priorities of the
    dict, or all eight). length counts the FCS: 64 for a PFC frame, below 64 for a runt, 68 for one that is
    too long. tag=(pcp, vid) puts a VLAN tag in front of the 0x8808, which makes it a data frame.
    pause_frame(time, ...) is an 802.3x PAUSE and control_frame(opcode, payload, ...) any control frame.
    bad_fcs only corrupts the FCS bytes: the block reads tuser, so send such a frame with fcs_error=True.
    A frame is queued like any other (env.send_wire(wire, fcs_error, port)), between data frames as needed.

Classification
    classify(wire, fcs_error, port_mac) gives the class of a frame by the control frame rows (DATA, SYNC,
    RUNT, FCS, ACTED, CONSUMED) with the enables and times of an acted-on frame. port_mac(mac_hi, mac_lo)
    gives the address as destination bytes. The model applies the same function when a frame's first beat is
    accepted, so record.outcome.control holds the class of every frame sent.

Timers
    PauseTimers(num_ports) answers expect(port, prio, cycle) with HIGH, LOW or EITHER from the loads, the
    PFC_RX_EN and PFC_RX_RATE writes and the resets. pause_bounds(A, T, rate) and stuck_window(rise, limit,
    tick_div) give the bounds of one load and of the stuck watch, where rate is a value or a port's schedule
    (timers.rates[port]). Cycle c ends at rising edge c (env.edge_index), so a beat
    accepted in cycle A is taken at edge A, and a value set by edge e holds from cycle e + 1.

NIC transmit
    PfcRx(env) ties it together: it loads the timers from every acted-on frame at its last beat, follows
    resets and runs NicTransmit, which checks tx_pause against the timers in every cycle and records the
    cycles in which each bit rose and fell (rises[port][prio], falls[port][prio]). The monitor wakes only when
    tx_pause changes or a bound begins, so a long pause costs a few wake-ups. Register writes that the timers
    depend on go through it: write_enable(port, value), write_rate(port, value), write_limit(port, value), the
    last kept in limits[port] for stuck_bounds(rise, fall, limits, tick_div). PfcRxEnv is an environment
    of either build with a PfcRx on every port, a beat every cycle on the MAC and no lossless priority. Its
    queue(port, wire) puts a frame on a port's MAC, accept_cycle(record) gives the cycle in which the frame's
    last beat was accepted, and irq_rise() waits for the next rise of irq.
"""
import struct

import cocotb
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time
from scapy.contrib.mac_control import MACControlClassBasedFlowControl, MACControlPause
from scapy.layers.l2 import Ether
from scapy.packet import Raw

from kpenv import DrivenEnv, KpEnv, packets, regs
from kpmac import wire_record
from kpmodel.pfcrx import (ACTED, CONSUMED, DATA, DEFAULT_RATE, EITHER, FCS, HIGH, LOW, MAX_TIME, OP_PAUSE,
                           OP_PFC, PRIOS, RUNT, SETTLE, SYNC, ControlClass, LimitSchedule, PauseTimers, classify,
                           pause_bounds, quantum, stored_rate, stuck_bounds, stuck_window)
from kpmodel.pfcrx import mac_bytes as port_mac

PFC_DST = "01:80:c2:00:00:01"
PARTNER_MAC = "02:00:00:00:00:a1"
CONTROL_TYPE = 0x8808
HALF_CYCLE_PS = 1500


def mac_string(value):
    """A 48-bit address or six bytes as aa:bb:cc:dd:ee:ff."""
    data = value if isinstance(value, (bytes, bytearray)) else value.to_bytes(6, "big")
    return ":".join(f"{byte:02x}" for byte in data)


def _finish(body, length, tag, bad_fcs):
    """Frame body cut or padded to length bytes with its FCS, with an optional VLAN tag inserted."""
    body = bytes(body)
    if tag is not None:
        pcp, vid = tag
        body = body[:12] + struct.pack(">HH", 0x8100, (pcp << 13) | vid) + body[12:]
    body = body[:length - 4].ljust(length - 4, b"\x00")
    fcs = packets.fcs(body)
    if bad_fcs:
        fcs = bytes(byte ^ 0xFF for byte in fcs)
    return body + fcs


def _times_and_enables(times, enables):
    if isinstance(times, dict):
        vector = [0] * PRIOS
        for prio, time in times.items():
            vector[prio] = time
        default = sum(1 << prio for prio in times)
    else:
        vector = list(times) + [0] * (PRIOS - len(times))
        default = 0xFF
    return vector, default if enables is None else enables


def pfc_frame(times=None, enables=None, dst=PFC_DST, src=PARTNER_MAC, opcode=OP_PFC, length=64, tag=None,
              bad_fcs=False):
    """PFC frame bytes as the MAC sends them, FCS included."""
    vector, enables = _times_and_enables(times or {}, enables)
    fields = {"_op_code": opcode, "_reserved": (enables >> 8) & 0xFF}
    for prio in range(PRIOS):
        fields[f"c{prio}_enabled"] = enables >> prio & 1
        fields[f"c{prio}_pause_time"] = vector[prio]
    frame = Ether(dst=dst, src=src) / MACControlClassBasedFlowControl(**fields)
    return _finish(bytes(frame), length, tag, bad_fcs)


def pause_frame(time, dst=PFC_DST, src=PARTNER_MAC, length=64, tag=None, bad_fcs=False):
    """802.3x PAUSE frame, which the block consumes."""
    frame = Ether(dst=dst, src=src) / MACControlPause(pause_time=time)
    return _finish(bytes(frame), length, tag, bad_fcs)


def control_frame(opcode, payload=b"", dst=PFC_DST, src=PARTNER_MAC, length=64, tag=None, bad_fcs=False):
    """Any MAC control frame: the opcode, then payload, padded to length."""
    frame = Ether(dst=dst, src=src, type=CONTROL_TYPE) / Raw(struct.pack(">H", opcode) + bytes(payload))
    return _finish(bytes(frame), length, tag, bad_fcs)


def accept_cycle(record):
    """Cycle in which the frame's last beat was accepted: recorded for an acted-on frame, else its end cycle."""
    return getattr(record, "accept_cycle", record.end_cycle)


class NicTransmit:
    """The NIC transmit scheduler's view of tx_pause, checked against the timers in every cycle."""

    def __init__(self, env, timers):
        self.env = env
        self.dut = env.dut
        self.timers = timers
        self.num_ports = timers.num_ports
        self.value = 0
        self.checked = 0
        self.rises = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        self.falls = [[[] for _ in range(PRIOS)] for _ in range(self.num_ports)]
        self.violations = 0
        self.reported = set()
        self.reset_cycles = set()
        self.enabled = True
        self.wake = Event()

    def bit(self, port, prio):
        return self.value >> (8 * port + prio) & 1

    def port_bits(self, port):
        return self.value >> (8 * port) & 0xFF

    def poke(self):
        """A load or a write added bounds: the monitor plans its next wake-up again."""
        self.wake.set()

    def check_until(self, last):
        """Checks the present value over the cycles from the last check up to last."""
        first = self.checked + 1
        if last < first:
            return
        if self.enabled:
            for port in range(self.num_ports):
                for prio in range(PRIOS):
                    self._check_bit(port, prio, first, last)
        self.checked = last

    def _check_bit(self, port, prio, first, last):
        seen = self.bit(port, prio)
        cycle = first
        while cycle <= last:
            if cycle in self.reset_cycles:
                cycle += 1
                continue
            wanted = self.timers.expect(port, prio, cycle)
            if wanted is not EITHER and wanted != seen:
                self._violation(port, prio, cycle, seen)
                return
            following = self.timers.next_after(port, prio, cycle)
            cycle = last + 1 if following is None else following

    def _violation(self, port, prio, cycle, seen):
        self.violations += 1
        if (port, prio) in self.reported:
            return
        self.reported.add((port, prio))
        load = self.timers.last_load(port, prio)
        detail = "no load since reset" if load is None else \
            f"last load in cycle {load.cycle} with time {load.time} at rate {load.rate}"
        must = "low" if seen else "high"
        self.env.error(f"tx_pause port {port} priority {prio} is {'high' if seen else 'low'} in cycle {cycle} "
                       f"where it must be {must} ({detail})")

    def _changed(self, new, edge):
        self.check_until(edge)
        changed = new ^ self.value
        for index in range(8 * self.num_ports):
            if changed >> index & 1:
                port, prio = divmod(index, 8)
                (self.rises if new >> index & 1 else self.falls)[port][prio].append(edge + 1)
        self.value = new

    def reset(self, cycle):
        """rst_n falls in cycle: the bits held up to it are checked under the old bounds.

        The bits may fall anywhere in that cycle, and the monitor can wake in it before they do, so the cycle
        itself is not checked.
        """
        self.reset_cycles.add(cycle)
        self.check_until(cycle - 1)
        self.timers.reset(cycle)
        self.poke()

    def _read(self):
        try:
            return int(self.dut.tx_pause.value)
        except ValueError:
            if self.env.reset_cycle or not self.env.in_reset:
                self.env.error(f"tx_pause is not 0 or 1 in every bit at cycle {self.env.edge_index()}")
            return 0

    async def run(self):
        env = self.env
        signal = self.dut.tx_pause
        while env.first_edge_ps is None:
            await RisingEdge(self.dut.clk)
        self.checked = env.edge_index()
        self.value = self._read()
        while True:
            boundary = self.timers.next_boundary(self.checked)
            triggers = [ValueChange(signal), self.wake.wait()]
            if boundary is not None:
                # half a cycle after the edge that sets the value of the boundary cycle
                target = env.edge_time(boundary - 1) + HALF_CYCLE_PS
                triggers.append(Timer(max(target - round(get_sim_time("ps")), 1), "ps"))
            await First(*triggers)
            self.wake.clear()
            edge = env.edge_index()
            new = self._read()
            if new != self.value:
                self._changed(new, edge)
            elif round(get_sim_time("ps")) != env.edge_time(edge):
                self.check_until(edge + 1)
            else:
                # at an edge the value it sets may not be readable yet
                self.check_until(edge)


class PfcRx:
    """Pause reception checks on an environment: timers, the NIC transmit monitor and the register writes."""

    def __init__(self, env, rate=None):
        self.env = env
        self.timers = PauseTimers(env.num_ports, rate)
        self.nic = NicTransmit(env, self.timers)
        self.acted = []
        self.last_bvalid = None
        self.limits = [LimitSchedule() for _ in range(env.num_ports)]
        env.driver.frame_listeners.append(self._frame_end)
        env.reset_listeners.append(self.nic.reset)
        env.reset_listeners.append(self._reset)
        cocotb.start_soon(self.nic.run())
        cocotb.start_soon(self._bvalid())

    def _frame_end(self, port, record, cycle):
        outcome = record.outcome
        control = getattr(outcome, "control", None)
        if control is None or control.kind != ACTED or record.cut:
            return
        accept = self.env.edge_index()
        record.accept_cycle = accept
        self.acted.append((port, accept, control))
        self.timers.load(port, accept, control.enables, control.times)
        self.nic.poke()

    def _reset(self, cycle):
        self.limits = [LimitSchedule(cycle) for _ in range(self.env.num_ports)]

    async def _bvalid(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.s_axil_bvalid)
            self.last_bvalid = self.env.edge_index() + 1

    async def write_enable(self, port, value):
        """Writes PFC_RX_EN of the port; the timers take the change from now to 8 cycles after bvalid."""
        entry = self.timers.write_enable(port, self.env.edge_index() + 1, None, value)
        await self.env.write(regs.port_reg(port, regs.P_PFC_RX_EN), value)
        self.timers.settle_enable(entry, self.last_bvalid)
        self.nic.poke()
        return self.last_bvalid

    async def write_rate(self, port, value):
        """Writes PFC_RX_RATE of the port, in force from the bvalid cycle of the write, which it returns."""
        addr = regs.port_reg(port, regs.P_PFC_RX_RATE)
        entry = self.timers.write_rate(port, self.env.edge_index() + 1, None, value)
        await self.env.write(addr, value)
        self.timers.settle_rate(entry, self.last_bvalid, self.env.model.regs[addr])
        self.nic.poke()
        return self.last_bvalid

    async def write_limit(self, port, value):
        """Writes PFC_RX_LIMIT of the port, which the stuck watch bounds take from now to the bvalid it returns."""
        addr = regs.port_reg(port, regs.P_PFC_RX_LIMIT)
        entry = self.limits[port].write(self.env.edge_index() + 1, value)
        await self.env.write(addr, value)
        self.limits[port].settle(entry, self.last_bvalid, self.env.model.regs[addr])
        return self.last_bvalid

    async def set_mac(self, port, address):
        """The port's MAC address as a 48-bit number, destination byte 0 in bits 47:40."""
        await self.env.write(regs.port_reg(port, regs.P_MAC_LO), address & 0xFFFFFFFF)
        await self.env.write(regs.port_reg(port, regs.P_MAC_HI), address >> 32)

    async def check_pause_register(self, port):
        """Reads PFC_RX_PAUSE while tx_pause of the port holds still and compares the two."""
        before = self.nic.port_bits(port)
        seen = await self.env.read(regs.port_reg(port, regs.P_PFC_RX_PAUSE))
        after = self.nic.port_bits(port)
        if before == after and seen != before:
            self.env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x}, tx_pause holds 0x{before:02x}")
        self.env.model.set_pfc_rx_pause(port, after)
        return seen

    def quantum(self, port):
        return quantum(self.timers.rate[port])

    def bounds(self, port, accept, time):
        return pause_bounds(accept, time, self.timers.rates[port])

    async def wait_idle(self, port=None, limit=None):
        """Waits until every timer of the port (or of all ports) must have stopped."""
        ports = range(self.env.num_ports) if port is None else [port]
        end = 0
        for index in ports:
            for prio in range(PRIOS):
                load = self.timers.last_load(index, prio)
                if load is not None:
                    end = max(end, load.bounds()[1] if load.time else load.cycle + SETTLE)
        wait = end - self.env.edge_index() + 2
        if limit is not None and wait > limit:
            self.env.error(f"timers run {wait} cycles more, beyond the test's limit of {limit}")
            wait = limit
        if wait > 0:
            await ClockCycles(self.env.dut.clk, wait)


class PfcRxEnv(KpEnv):
    """Either build with a beat every cycle on every MAC port, pause reception checked and no lossless priority."""

    def __init__(self, dut, seed=1, rate=None):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed=seed, num_ports=num_ports, mac_w=len(dut.mac_rx_tdata) // num_ports,
                         hold_in_reset=False)
        self.rx = PfcRx(self, rate)
        self.nic = self.rx.nic

    # no lossless priority here either, so the lossy environment's MAC check serves
    _pfc_mac = DrivenEnv._pfc_mac

    def queue(self, port, wire, fcs_error=False, not_before=None):
        """Queues wire bytes on the port's MAC, after the frames already queued there."""
        record = wire_record(wire, port, fcs_error)
        record.not_before = not_before
        self.mac_queues[port].append(record)
        return record

    async def irq_rise(self):
        """The cycle that ends at the next rising edge of irq."""
        await RisingEdge(self.dut.irq)
        return self.edge_index()

    async def _pfc_monitor(self):
        if self.pfc is None:
            return
        await super()._pfc_monitor()

    async def bring_up(self, enables=0, ports=None, shared_pool=14000, alpha=3, port_regs=None, global_regs=None):
        """Reset, the pools of every queue, PFC_RX_EN of every port, and the ports enabled."""
        ports = (1 << self.num_ports) - 1 if ports is None else ports
        await self.reset()
        await self.wait_init()
        await self.write(regs.SHARED_POOL, shared_pool)
        for port in range(self.num_ports):
            for prio in range(PRIOS):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
            for offset, value in (port_regs or {}).items():
                await self.write(regs.port_reg(port, offset), value)
        for addr, value in (global_regs or {}).items():
            await self.write(addr, value)
        await self.write(regs.COMMIT, 1)
        for port in range(self.num_ports):
            if enables:
                await self.rx.write_enable(port, enables)
        await self.enable(ports)

    async def wait_mac(self):
        for queue in self.mac_queues:
            await queue.wait()

    async def drain(self, quiet_cycles=20000):
        await self.wait_mac()
        saved, self.mac = self.mac, None
        try:
            await super().drain(quiet_cycles)
        finally:
            self.mac = saved

    async def finish_rx(self):
        """Drain, the counters against the model, the idle buffer and every check so far."""
        await self.drain()
        await self.check_counters()
        await self.check_idle_state()
        for port in range(self.num_ports):
            await self.rx.check_pause_register(port)
        for key, queue in self.expected.items():
            if queue:
                self.error(f"{len(queue)} packets missing on queue {key}")
        self.check()


__all__ = ["ACTED", "CONSUMED", "DATA", "DEFAULT_RATE", "EITHER", "FCS", "HIGH", "LOW", "MAX_TIME", "OP_PAUSE",
           "OP_PFC", "PFC_DST", "PARTNER_MAC", "PRIOS", "RUNT", "SETTLE", "SYNC", "ControlClass", "NicTransmit",
           "LimitSchedule", "PauseTimers", "PfcRx", "PfcRxEnv", "accept_cycle", "classify", "control_frame",
           "mac_string", "pause_bounds", "pause_frame", "pfc_frame", "port_mac", "quantum", "stored_rate",
           "stuck_bounds", "stuck_window"]
