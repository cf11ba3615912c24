from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import KpEnv, packets, regs

MAC_WIDTH = {1: 512, 4: 128}
# 25 Gb/s in a 3 ns cycle
PORT_WIRE_BYTES = 9.375
FILLER_LENGTH = 9000
TICK = 333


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
        super().__init__(dut, seed=seed, num_ports=num_ports, wire_rate=PORT_WIRE_BYTES if num_ports > 1 else None)
        if num_ports > 1:
            self.pfc = PortZeroPfc(dut, MAC_WIDTH[num_ports])
        self.pfc_cycles = []

    @property
    def mac_record(self):
        """The frame that port 0 of the MAC driver is sending."""
        return self.driver.ports[0].frame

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
