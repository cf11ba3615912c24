import math
from collections import deque
from fractions import Fraction

from cocotb.triggers import RisingEdge

# preamble, start delimiter and the minimum gap, in bytes
WIRE_OVERHEAD = 20


class WireFrame:
    def __init__(self, wire, fcs_error, port, label):
        self.wire = wire
        self.fcs_error = fcs_error
        self.port = port
        self.label = label
        self.outcome = None
        self.aborted = False
        self.cut = False
        self.beat_cycles = []
        self.start_cycle = None
        self.end_cycle = None


def wire_record(frame_wire, port, fcs_error=False, label=None, aborted=False):
    record = WireFrame(frame_wire, fcs_error, port, label)
    record.aborted = aborted
    return record


class FrameQueue:
    """Frames of one port in order; a frame may name the first cycle it can start in (not_before)."""

    def __init__(self, driver=None, port=0):
        self.driver = driver
        self.port = port
        self.frames = deque()

    def pending(self):
        return bool(self.frames)

    def __call__(self, port, cycle):
        if not self.frames:
            return None
        start = getattr(self.frames[0], "not_before", None)
        if start is not None and cycle < start:
            return None
        return self.frames.popleft()

    def append(self, record):
        self.frames.append(record)

    # the calls of a stream source, for tests of one port
    def count(self):
        return len(self.frames)

    @property
    def active(self):
        return self.driver.ports[self.port].frame is not None

    def idle(self):
        return not self.frames and not self.active

    async def wait(self):
        while not self.idle():
            await RisingEdge(self.driver.dut.clk)

    def set_pause_generator(self, generator=None):
        self.driver.set_pause(self.port, generator)

    def clear_pause_generator(self):
        self.driver.set_pause(self.port, None)


class PortStream:
    def __init__(self, index):
        self.index = index
        self.source = None
        self.frame = None
        self.beat = 0
        self.valid = False
        self.sent = []
        self.pause = None
        self.paused = False
        self.stall_at = None
        self.wire_free = None
        self.wire_start = None
        self.starved = True


class MacDriver:
    """MAC receive side of every port of either build.

    With a wire rate, every port starts its frames at that rate on average: a frame that starts on time keeps
    the fractional wire time left by the one before it, so rounding to whole cycles never lowers the offered
    rate. Without one, frames follow each other with a beat every cycle. Per port, a pause generator drops
    tvalid inside or between frames, a gap adds idle cycles after a frame, and a stall holds tvalid low from a
    given beat of the current frame on.

    In reset a frame in progress is either dropped or, with hold_in_reset, kept and finished after the reset,
    as a real link does.
    """

    def __init__(self, env, num_ports, mac_w, wire_rate=None, hold_in_reset=False):
        self.env = env
        self.dut = env.dut
        self.num_ports = num_ports
        self.mac_w = mac_w
        self.beat_bytes = mac_w // 8
        self.wire_rate = None if wire_rate is None else Fraction(wire_rate)
        self.port_rates = {}
        self.hold_in_reset = hold_in_reset
        self.ports = [PortStream(port) for port in range(num_ports)]
        self.gap = [None] * num_ports
        self.beat_listeners = []
        # called as listener(port, record, cycle) when a frame's last beat is accepted
        self.frame_listeners = []
        self.cut = []
        self.driven = None
        self.signals = (self.dut.mac_rx_tdata, self.dut.mac_rx_tkeep, self.dut.mac_rx_tvalid,
                        self.dut.mac_rx_tlast, self.dut.mac_rx_tuser)

    @property
    def wire_free(self):
        return [port.wire_free for port in self.ports]

    @property
    def wire_start(self):
        return [port.wire_start for port in self.ports]

    def set_source(self, port, source):
        self.ports[port].source = source

    def set_pause(self, port, generator):
        """tvalid low in the cycles in which the generator yields True.

        The first value is drawn at once and each later one in the cycle after the value before it is used,
        which keeps the draws from a generator shared with other stimulus in a fixed order.
        """
        stream = self.ports[port]
        stream.pause = generator
        stream.paused = False if generator is None else bool(next(generator, False))

    def set_rate(self, port, wire_rate):
        """Wire rate of one port in bytes a cycle, or None for a beat every cycle."""
        self.port_rates[port] = None if wire_rate is None else Fraction(wire_rate)

    def rate(self, port):
        return self.port_rates.get(port, self.wire_rate)

    def busy(self):
        return any(port.frame is not None for port in self.ports)

    def beats(self, record):
        return -(-len(record.wire) // self.beat_bytes)

    # holding a port inside its frame
    def stall(self, port, beat):
        """Holds tvalid of the port low once the current or next frame has had beat beats taken."""
        self.ports[port].stall_at = beat

    def release(self, port):
        self.ports[port].stall_at = None

    async def wait_stalled(self, port):
        """Waits until the port is inside a frame with tvalid low because of its stall, and returns the frame."""
        stream = self.ports[port]
        while not (stream.frame is not None and not stream.valid and stream.stall_at is not None and
                   stream.beat >= stream.stall_at):
            await RisingEdge(self.dut.clk)
        return stream.frame

    # bus
    def _drive(self):
        data = keep = valid = last = user = 0
        full_keep = (1 << self.beat_bytes) - 1
        for port in self.ports:
            if not port.valid:
                continue
            record = port.frame
            start = port.beat * self.beat_bytes
            chunk = record.wire[start:start + self.beat_bytes]
            data |= int.from_bytes(chunk, "little") << (port.index * self.mac_w)
            keep |= (full_keep >> (self.beat_bytes - len(chunk))) << (port.index * self.beat_bytes)
            valid |= 1 << port.index
            if start + self.beat_bytes >= len(record.wire):
                last |= 1 << port.index
                if record.fcs_error:
                    user |= 1 << port.index
        values = (data, keep, valid, last, user)
        if values == self.driven:
            return
        for index, signal in enumerate(self.signals):
            if self.driven is None or values[index] != self.driven[index]:
                signal.value = values[index]
        self.driven = values

    def _paused(self, port):
        if port.pause is None:
            return False
        paused = port.paused
        port.paused = bool(next(port.pause, False))
        return paused

    def _start(self, port):
        free = port.wire_free
        cycle = self.env.cycle
        if free is not None and cycle < math.ceil(free):
            return
        record = port.source(port.index, cycle)
        if record is None:
            port.starved = True
            return
        on_time = free is not None and not port.starved and cycle == math.ceil(free)
        start = free if on_time else Fraction(cycle)
        port.starved = False
        if port.wire_start is None:
            port.wire_start = start
        record.beat_cycles = []
        port.frame = record
        port.beat = 0
        port.sent.append(record)
        gap = self.gap[port.index]
        extra = gap() if gap is not None else 0
        rate = self.rate(port.index)
        if rate is not None:
            port.wire_free = start + (len(record.wire) + WIRE_OVERHEAD) / rate + extra
        elif extra:
            port.wire_free = start + self.beats(record) + extra
        else:
            port.wire_free = None

    def _take(self, port):
        env = self.env
        record = port.frame
        if port.beat == 0:
            record.start_cycle = env.cycle
            env._model_receive(record)
        record.beat_cycles.append(env.cycle)
        for listener in self.beat_listeners:
            listener(port.index, record, port.beat)
        port.beat += 1
        if port.beat * self.beat_bytes >= len(record.wire):
            record.end_cycle = env.cycle
            if record.label is not None:
                env.log.info("mac frame %s ends at cycle %d", record.label, env.cycle)
            port.frame = None
            for listener in self.frame_listeners:
                listener(port.index, record, env.cycle)

    def _reset_cycle(self):
        for port in self.ports:
            paused = self._paused(port)
            record = port.frame
            if record is None:
                continue
            if not self.hold_in_reset or port.beat == 0:
                record.cut = True
                port.frame = None
                port.valid = False
                continue
            if not record.cut:
                record.cut = True
                self.cut.append(record)
            # tready is low in reset, so a beat on offer stays on offer
            if not port.valid:
                port.valid = not paused and not (port.stall_at is not None and port.beat >= port.stall_at)

    async def run(self):
        env = self.env
        dut = self.dut
        self._drive()
        while True:
            await RisingEdge(dut.clk)
            if env.in_reset:
                self._reset_cycle()
                self._drive()
                continue
            ready = int(dut.mac_rx_tready.value)
            for port in self.ports:
                bit = 1 << port.index
                held = port.valid and not ready & bit
                if port.valid and ready & bit:
                    self._take(port)
                if port.frame is None and port.source is not None:
                    self._start(port)
                paused = self._paused(port)
                if port.frame is None:
                    port.valid = False
                elif not held:
                    stalled = port.stall_at is not None and port.beat >= port.stall_at
                    port.valid = not paused and not stalled
                if env.port_up and env.enabled_ports & bit and not ready & bit:
                    env.error(f"mac_rx_tready of port {port.index} low at cycle {env.cycle} while the block runs")
                    env.port_up = False
            self._drive()
