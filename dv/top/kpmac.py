from cocotb.triggers import RisingEdge

from kpenv import KpEnv, WireFrame

WIRE_OVERHEAD = 20


class PortStream:
    def __init__(self, index, wire_bytes_per_cycle):
        self.index = index
        self.wire_rate = wire_bytes_per_cycle
        self.frame = None
        self.beat = 0
        self.next_start = 0
        self.source = None
        self.sent = []


class MacDriver:
    """MAC receive side of every port, paced at the port's line rate.

    Each port asks its source for the next frame when the wire is free, so a
    source can hold back a priority in the cycle the frame would start.
    """

    def __init__(self, env, num_ports, mac_w, wire_bytes_per_cycle):
        self.env = env
        self.dut = env.dut
        self.num_ports = num_ports
        self.beat_bytes = mac_w // 8
        self.mac_w = mac_w
        self.ports = [PortStream(port, wire_bytes_per_cycle) for port in range(num_ports)]
        self.gap = [lambda: 0 for _ in range(num_ports)]
        self.beat_listeners = []

    def set_source(self, port, source):
        self.ports[port].source = source

    def busy(self):
        return any(port.frame is not None for port in self.ports)

    def beats(self, record):
        return -(-len(record.wire) // self.beat_bytes)

    def _drive(self):
        dut = self.dut
        data = keep = valid = last = user = 0
        full_keep = (1 << self.beat_bytes) - 1
        for port in self.ports:
            record = port.frame
            if record is None:
                continue
            start = port.beat * self.beat_bytes
            chunk = record.wire[start:start + self.beat_bytes]
            is_last = start + self.beat_bytes >= len(record.wire)
            data |= int.from_bytes(chunk, "little") << (port.index * self.mac_w)
            keep |= (full_keep >> (self.beat_bytes - len(chunk))) << (port.index * self.beat_bytes)
            valid |= 1 << port.index
            if is_last:
                last |= 1 << port.index
                if record.fcs_error:
                    user |= 1 << port.index
        dut.mac_rx_tdata.value = data
        dut.mac_rx_tkeep.value = keep
        dut.mac_rx_tvalid.value = valid
        dut.mac_rx_tlast.value = last
        dut.mac_rx_tuser.value = user

    async def run(self):
        env = self.env
        dut = self.dut
        self._drive()
        while True:
            await RisingEdge(dut.clk)
            if env.in_reset:
                for port in self.ports:
                    port.frame = None
                self._drive()
                continue
            ready = int(dut.mac_rx_tready.value)
            valid = int(dut.mac_rx_tvalid.value)
            for port in self.ports:
                bit = 1 << port.index
                record = port.frame
                if record is not None and valid & bit and ready & bit:
                    if port.beat == 0:
                        record.start_cycle = env.cycle
                        env._model_receive(record)
                    record.beat_cycles.append(env.cycle)
                    for listener in self.beat_listeners:
                        listener(port.index, record, port.beat)
                    port.beat += 1
                    if port.beat * self.beat_bytes >= len(record.wire):
                        record.end_cycle = env.cycle
                        port.frame = None
                if port.frame is None and port.source is not None and env.cycle >= port.next_start:
                    record = port.source(port.index, env.cycle)
                    if record is not None:
                        record.beat_cycles = []
                        port.frame = record
                        port.beat = 0
                        port.sent.append(record)
                        wire_cycles = -(-int((len(record.wire) + WIRE_OVERHEAD) * 1000) //
                                        int(port.wire_rate * 1000))
                        port.next_start = env.cycle + max(wire_cycles, self.beats(record)) + self.gap[port.index]()
                if env.port_up and env.enabled_ports & bit and not ready & bit:
                    env.error(f"mac_rx_tready of port {port.index} low at cycle {env.cycle} while the block runs")
                    env.port_up = False
            self._drive()


def wire_record(frame_wire, port, fcs_error=False, label=None, aborted=False):
    record = WireFrame(frame_wire, fcs_error, port, label)
    record.aborted = aborted
    record.beat_cycles = []
    record.start_cycle = None
    record.end_cycle = None
    return record


class DrivenEnv(KpEnv):
    """Environment whose MAC side is the paced driver above instead of one stream source."""

    def __init__(self, dut, seed, num_ports, mac_w, wire_bytes_per_cycle):
        super().__init__(dut, seed=seed, num_ports=num_ports)
        self.enabled_ports = 0
        self.driver = MacDriver(self, num_ports, mac_w, wire_bytes_per_cycle)
        # the mac buses are idle, not floating, until the driver starts
        self.driver._drive()

    def start_driver(self):
        # the stream source of the base class stays idle, the driver owns the bus from here
        import cocotb
        cocotb.start_soon(self.driver.run())

    def _model_receive(self, record):
        now_us = (self.cycle - self.reset_cycle) // 333
        outcome = self.model.receive(record.port, record.wire, record.fcs_error, now_us=now_us,
                                     aborted=getattr(record, "aborted", False))
        if outcome.forwarded:
            key = (outcome.meta.port, outcome.meta.qprio)
            self.expected.setdefault(key, __import__("collections").deque()).append(outcome)
        record.outcome = outcome

    async def _protocol_monitor(self):
        dut = self.dut
        held = None
        while True:
            await RisingEdge(dut.clk)
            if self.in_reset:
                held = None
                continue
            valid = dut.host_tvalid.value
            ready = dut.host_tready.value
            if held is not None:
                now = (int(dut.host_tdata.value), int(dut.host_tkeep.value), int(dut.host_tlast.value),
                       int(dut.host_tuser.value))
                if now != held:
                    self.error(f"host outputs changed while stalled at cycle {self.cycle}")
            if valid and not ready:
                held = (int(dut.host_tdata.value), int(dut.host_tkeep.value), int(dut.host_tlast.value),
                        int(dut.host_tuser.value))
            else:
                held = None

    async def _pfc_mac(self):
        """Lossy ports never ask for a PFC frame."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.in_reset and int(dut.pfc_req.value):
                self.error(f"pfc_req 0x{int(dut.pfc_req.value):x} at cycle {self.cycle} with no lossless priority")
                while int(dut.pfc_req.value):
                    await RisingEdge(dut.clk)

    async def _pfc_monitor(self):
        return

    async def enable_ports(self, mask):
        ctrl = self.model.regs[0x004]
        await self.write(0x004, (ctrl & ~0xF) | mask)
        self.enabled_ports = mask
        self.port_up = mask != 0

    async def drain_driven(self, quiet_cycles=20000):
        while self.driver.busy() or any(self._source_pending(port) for port in range(self.num_ports)):
            await RisingEdge(self.dut.clk)
        await self.drain(quiet_cycles)

    def _source_pending(self, port):
        source = self.driver.ports[port].source
        return bool(getattr(source, "pending", lambda: False)())
