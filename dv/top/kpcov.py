from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import KpEnv, packets, regs

MAC_WIDTH = {1: 512, 4: 128}
# 25 Gb/s in a 3 ns cycle, and the preamble, SFD and gap of each frame
PORT_WIRE_BYTES = 9.375
WIRE_OVERHEAD = 20
FILLER_LENGTH = 9000
TICK = 333


class PortZeroMac:
    """Sends frames on port 0 of the MAC bus at the port's line rate and leaves the other ports idle."""

    def __init__(self, dut, width, wire_bytes_per_cycle):
        self.dut = dut
        self.lanes = width // 8
        self.rate = wire_bytes_per_cycle
        self.frames = deque()
        self.busy = False
        self._idle()

    def _idle(self):
        self.dut.mac_rx_tvalid.value = 0
        self.dut.mac_rx_tlast.value = 0
        self.dut.mac_rx_tuser.value = 0

    async def send(self, frame):
        self.frames.append(frame)
        if not self.busy:
            self.busy = True
            cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        # wire bytes the link has carried and the frames have not used yet
        credit = float(self.lanes)
        while self.frames:
            frame = self.frames.popleft()
            wire = bytes(frame.tdata)
            fcs_error = int(frame.tuser or 0)
            credit -= WIRE_OVERHEAD
            for start in range(0, len(wire), self.lanes):
                beat = wire[start:start + self.lanes]
                while credit < len(beat):
                    self._idle()
                    await RisingEdge(dut.clk)
                    credit += self.rate
                last = start + self.lanes >= len(wire)
                dut.mac_rx_tdata.value = int.from_bytes(beat, "little")
                dut.mac_rx_tkeep.value = (1 << len(beat)) - 1
                dut.mac_rx_tlast.value = int(last)
                dut.mac_rx_tuser.value = fcs_error if last else 0
                dut.mac_rx_tvalid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    credit = min(credit + self.rate, 2.0 * self.lanes)
                    if int(dut.mac_rx_tready.value) & 1:
                        break
                credit -= len(beat)
            self._idle()
        self.busy = False

    async def wait(self):
        while self.busy or self.frames:
            await RisingEdge(self.dut.clk)


class PortZeroPfc:
    """Collects the PFC frames of port 0."""

    def __init__(self, dut, width):
        self.dut = dut
        self.lanes = width // 8

    async def recv(self):
        dut = self.dut
        data = bytearray()
        while True:
            await RisingEdge(dut.clk)
            if int(dut.pfc_tvalid.value) & 1 and int(dut.pfc_tready.value) & 1:
                beat = (int(dut.pfc_tdata.value) & ((1 << (8 * self.lanes)) - 1)).to_bytes(self.lanes, "little")
                count = bin(int(dut.pfc_tkeep.value) & ((1 << self.lanes) - 1)).count("1")
                data += beat[:count]
                if int(dut.pfc_tlast.value) & 1:
                    return SimpleNamespace(tdata=bytes(data))


class CovEnv(KpEnv):
    """KpEnv on either build, with traffic on port 0 only; in KP4 the other three ports stay idle and port 0 runs at
    its 25 Gb/s."""

    def __init__(self, dut, seed):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed=seed, num_ports=num_ports)
        if num_ports > 1:
            dut.mac_rx_tdata.value = 0
            dut.mac_rx_tkeep.value = 0
            self.mac = PortZeroMac(dut, MAC_WIDTH[num_ports], PORT_WIRE_BYTES)
            self.pfc = PortZeroPfc(dut, MAC_WIDTH[num_ports])
        self.pfc_cycles = []

    def _model_receive(self, record):
        # a frame the test will cut by disabling its port is admitted and then rolled back
        if getattr(record, "aborted", False):
            now_us = (self.cycle - self.reset_cycle) // TICK
            record.outcome = self.model.receive(record.port, record.wire, record.fcs_error, now_us=now_us,
                                                aborted=True)
            return
        super()._model_receive(record)

    async def watch_pfc(self):
        """Records the cycle at which each PFC frame of port 0 is complete."""
        seen = 0
        while True:
            await RisingEdge(self.dut.clk)
            while len(self.pfc_frames) > seen:
                self.pfc_cycles.append(self.cycle)
                seen += 1


def filler():
    return packets.udp_sized(FILLER_LENGTH, seed=5)


async def block_output(env):
    """Host stalled behind a filler on a strict priority, so no other queue is read."""
    env.host.pause = True
    env.credit_hold = True
    await env.send(filler())
    await env.wait_mac()
    await ClockCycles(env.dut.clk, 100)


async def release_output(env):
    env.host.pause = False
    env.credit_hold = False
    await env.drain()


async def check_interrupt(env, cause, name):
    status = await env.read(regs.INT_STATUS)
    if not status >> cause & 1:
        env.error(f"INT_STATUS 0x{status:02x} lacks {name}")
    await env.write(regs.INT_ENABLE, 1 << cause)
    await ClockCycles(env.dut.clk, 2)
    if not int(env.dut.irq.value):
        env.error(f"irq low with {name} pending and enabled")
    await env.write(regs.INT_STATUS, 1 << cause)
    await env.write(regs.INT_ENABLE, 0)
    await ClockCycles(env.dut.clk, 2)
    if int(env.dut.irq.value):
        env.error(f"irq high after {name} was cleared")
