from types import SimpleNamespace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import KpEnv, packets, regs

MAC_WIDTH = {1: 512, 4: 128}
# 25 Gb/s in a 3 ns cycle
PORT_WIRE_BYTES = 9.375
FILLER_LENGTH = 9000
TICK = 333


class EveryPortPfc:
    """Collects the PFC frames of every port and hands on those of the case's port.

    A frame on any other port is an error, because only the case's port has a lossless priority."""

    def __init__(self, env, width):
        self.env = env
        self.lanes = width // 8
        self.frames = [bytearray() for _ in range(env.num_ports)]

    async def recv(self):
        env = self.env
        dut = env.dut
        frames = self.frames
        while True:
            await RisingEdge(dut.clk)
            if env.in_reset:
                for frame in frames:
                    frame.clear()
                continue
            valid = int(dut.pfc_tvalid.value) & int(dut.pfc_tready.value)
            if not valid:
                continue
            data = int(dut.pfc_tdata.value)
            keep = int(dut.pfc_tkeep.value)
            last = int(dut.pfc_tlast.value)
            done = None
            for port in range(env.num_ports):
                if not valid >> port & 1:
                    continue
                beat = (data >> (8 * self.lanes * port)) & ((1 << (8 * self.lanes)) - 1)
                count = bin((keep >> (self.lanes * port)) & ((1 << self.lanes) - 1)).count("1")
                frames[port] += beat.to_bytes(self.lanes, "little")[:count]
                if not last >> port & 1:
                    continue
                if port == env.port:
                    done = bytes(frames[port])
                else:
                    env.error(f"PFC frame on port {port} at cycle {env.cycle}, the case runs on port {env.port}")
                frames[port].clear()
            if done is not None:
                return SimpleNamespace(tdata=done)


class EveryPortMac:
    """Waits for the frames queued on every port of the MAC driver."""

    def __init__(self, env):
        self.env = env

    async def wait(self):
        for queue in self.env.mac_queues:
            await queue.wait()


class CovEnv(KpEnv):
    """KpEnv on either build, with the traffic of a case on the port of its turn.

    In KP4 a case, or each part of it, runs on a port picked in turn (the turn modulo four), and a port runs at
    its 25 Gb/s. A case whose parts move between ports calls spread() before bring_up, so that every port is
    configured and enabled alike."""

    def __init__(self, dut, seed, port=0):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed=seed, num_ports=num_ports, wire_rate=PORT_WIRE_BYTES if num_ports > 1 else None)
        self.port = port % num_ports
        self.case_ports = (self.port,)
        self.mac = EveryPortMac(self)
        if num_ports > 1:
            dut.pfc_tready.value = (1 << num_ports) - 1
            self.pfc = EveryPortPfc(self, MAC_WIDTH[num_ports])
        self.pfc_cycles = []

    # ports of the case
    def spread(self):
        self.case_ports = tuple(range(self.num_ports))

    def use_port(self, turn):
        self.port = turn % self.num_ports
        if self.port not in self.case_ports:
            self.case_ports += (self.port,)

    async def move_to(self, turn):
        """Moves the case to the port of a turn once every frame queued so far has left the MAC, so that frames
        of two ports never meet at admission."""
        port = turn % self.num_ports
        if port != self.port:
            await self.mac.wait()
        self.use_port(port)

    def qid(self, prio):
        return 8 * self.port + prio

    @property
    def port_bit(self):
        return 1 << self.port

    @property
    def mac_record(self):
        """The frame that the case's port of the MAC driver is sending."""
        return self.driver.ports[self.port].frame

    @property
    def port_stats(self):
        return self.model.port_stats[self.port]

    def port_reg(self, offset):
        return regs.port_reg(self.port, offset)

    def queue_reg(self, prio, offset):
        return regs.queue_reg(self.port, prio, offset)

    # bring-up of the case's ports
    async def configure(self, shared_pool=14000, alpha=3, floors=None, queue_regs=None, port_regs=None,
                        global_regs=None):
        await self.write(regs.SHARED_POOL, shared_pool)
        for port in self.case_ports:
            for prio in range(8):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
                if floors:
                    await self.write(regs.queue_reg(port, prio, regs.Q_FLOOR), floors[prio])
            for (prio, offset), value in (queue_regs or {}).items():
                await self.write(regs.queue_reg(port, prio, offset), value)
            for offset, value in (port_regs or {}).items():
                await self.write(regs.port_reg(port, offset), value)
        for addr, value in (global_regs or {}).items():
            await self.write(addr, value)
        await self.write(regs.COMMIT, 1)

    async def enable(self, ports=None):
        if ports is None:
            ports = sum(1 << port for port in self.case_ports)
        await super().enable(ports)

    async def write_ports(self, offset, value):
        """One port register written alike on every port of the case."""
        for port in self.case_ports:
            await self.write(regs.port_reg(port, offset), value)

    # traffic on the case's port
    async def send(self, frame, fcs_error=False, port=None, label=None):
        return await super().send(frame, fcs_error, self.port if port is None else port, label)

    async def send_wire(self, wire, fcs_error=False, port=None, label=None):
        return await super().send_wire(wire, fcs_error, self.port if port is None else port, label)

    async def _pfc_mac(self):
        """Grants the case's port, as the MAC of KP1 does, and leaves pfc_gnt alone otherwise."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            bit = self.port_bit
            if int(dut.pfc_req.value) & bit:
                for _ in range(self.pfc_grant_delay):
                    await RisingEdge(dut.clk)
                dut.pfc_gnt.value = bit
                await RisingEdge(dut.clk)
                dut.pfc_gnt.value = 0
                # wait for the frame before looking at the request again
                while not (int(dut.pfc_tvalid.value) & bit and int(dut.pfc_tready.value) & bit and
                           int(dut.pfc_tlast.value) & bit):
                    await RisingEdge(dut.clk)
            elif int(dut.pfc_req.value) and not self.in_reset:
                self.error(f"pfc_req 0x{int(dut.pfc_req.value):x} at cycle {self.cycle}, the case runs on port "
                           f"{self.port}")
                while int(dut.pfc_req.value) & ~bit:
                    await RisingEdge(dut.clk)

    async def watch_pfc(self):
        """Records the cycle at which each PFC frame of the case's port is complete."""
        seen = 0
        while True:
            await RisingEdge(self.dut.clk)
            while len(self.pfc_frames) > seen:
                self.pfc_cycles.append(self.cycle)
                seen += 1

    def count_pfc(self, kinds):
        """Adds PFC frames of the case's port, as xoff or xon, to the model's counters."""
        self.port_stats["PFC_XOFF_FRAMES"] += kinds.count("xoff")
        self.port_stats["PFC_XON_FRAMES"] += kinds.count("xon")


def pfc_kinds(frames):
    return ["xoff" if any(frame["times"]) else "xon" for frame in frames]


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
