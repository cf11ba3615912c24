from itertools import compress

from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import CheckError, DrivenEnv, packets, regs
from kpmac import wire_record
from kpmodel import Meta

# bytes on the wire in one 3 ns cycle: 25 Gb/s for KP4, 100 Gb/s for KP1
WIRE_BYTES = {4: 9.375, 1: 37.5}
MAC_WIDTH = {4: 128, 1: 512}


class PortsEnv(DrivenEnv):
    """Every MAC port driven at its line rate, PFC answered per port, on either build."""

    def __init__(self, dut, seed):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed=seed, num_ports=num_ports, mac_w=MAC_WIDTH[num_ports],
                         wire_bytes_per_cycle=WIRE_BYTES[num_ports])
        self.queues = self.mac_queues
        self.lossless = False
        self.pfc_gnt_owned = False
        dut.pfc_tready.value = (1 << num_ports) - 1
        self.port_pfc = [[] for _ in range(num_ports)]
        self.loose = {}

    # pfc, answered only in tests that make a priority lossless
    async def _pfc_mac(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        req, gnt = dut.pfc_req, dut.pfc_gnt
        tvalid, tready, tlast = dut.pfc_tvalid, dut.pfc_tready, dut.pfc_tlast
        tdata, tkeep = dut.pfc_tdata, dut.pfc_tkeep
        width = MAC_WIDTH[self.num_ports] // 8
        frames = [bytearray() for _ in range(self.num_ports)]
        pending = [None] * self.num_ports
        # pfc_gnt is written only when it changes, and again after a test has owned it
        driven = None
        while True:
            await edge
            if self.pfc_gnt_owned:
                driven = None
                continue
            if self.in_reset:
                if driven != 0:
                    gnt.value = 0
                    driven = 0
                pending = [None] * self.num_ports
                frames = [bytearray() for _ in range(self.num_ports)]
                continue
            request = int(req.value)
            if request and not self.lossless:
                self.error(f"pfc_req 0x{request:x} at cycle {self.cycle} with no lossless priority")
            valid = int(tvalid.value)
            grant = 0
            if valid or request or pending.count(None) != self.num_ports:
                if valid:
                    ready = int(tready.value)
                    last = int(tlast.value)
                    data = int(tdata.value)
                    keep = int(tkeep.value)
                for port in range(self.num_ports):
                    bit = 1 << port
                    if valid & bit and ready & bit:
                        beat = (data >> (port * width * 8)) & ((1 << (width * 8)) - 1)
                        count = bin((keep >> (port * width)) & ((1 << width) - 1)).count("1")
                        frames[port] += beat.to_bytes(width, "little")[:count]
                        if last & bit:
                            self.port_pfc[port].append((self.cycle, packets.parse_pfc(bytes(frames[port]))))
                            if len(frames[port]) != 60:
                                self.error(f"PFC frame of {len(frames[port])} bytes on port {port}")
                            frames[port] = bytearray()
                            pending[port] = None
                        continue
                    if request & bit and pending[port] is None:
                        pending[port] = self.cycle + self.pfc_grant_delay
                    if pending[port] is not None and pending[port] >= 0 and self.cycle >= pending[port]:
                        grant |= bit
                        pending[port] = -1
            if grant != driven:
                gnt.value = grant
                driven = grant

    # host packets whose data is not defined in part
    def _host_packet(self, frame):
        first = frame.tuser[0]
        meta = Meta.unpack(first, 0)
        queue = self.expected.get((meta.port, meta.qprio))
        if queue and id(queue[0]) in self.loose:
            start, end = self.loose.pop(id(queue[0]))
            data = bytes(compress(frame.tdata, frame.tkeep))
            expected = queue[0]
            expected.data = expected.data[:start] + data[start:end] + expected.data[end:]
        super()._host_packet(frame)

    # traffic
    def queue_frame(self, frame, port, fcs_error=False, label=None, aborted=False, not_before=None):
        record = wire_record(packets.with_fcs(frame), port, fcs_error=fcs_error, label=label, aborted=aborted)
        record.not_before = not_before
        self.queues[port].frames.append(record)
        return record

    def queue_wire(self, wire, port, fcs_error=False, label=None):
        record = wire_record(wire, port, fcs_error=fcs_error, label=label)
        record.not_before = None
        self.queues[port].frames.append(record)
        return record

    async def wait_sent(self, limit=0, pending=60):
        while sum(len(queue.frames) for queue in self.queues) > limit or self.pending() > pending:
            await ClockCycles(self.dut.clk, 32)

    async def wait_idle(self):
        """Every queued frame has left the MAC."""
        while any(queue.frames for queue in self.queues) or self.driver.busy():
            await RisingEdge(self.dut.clk)

    async def bring_up(self, qpns=(), ports=None, shared_pool=14000, alpha=3, floor=32, port_regs=None,
                       queue_regs=None, global_regs=None):
        ports = (1 << self.num_ports) - 1 if ports is None else ports
        await self.reset()
        await self.wait_init()
        await self.write(regs.SHARED_POOL, shared_pool)
        for port in range(self.num_ports):
            for prio in range(8):
                await self.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
                await self.write(regs.queue_reg(port, prio, regs.Q_FLOOR), floor)
            for offset, value in (port_regs or {}).items():
                await self.write(regs.port_reg(port, offset), value(port) if callable(value) else value)
        for (port, prio, offset), value in (queue_regs or {}).items():
            await self.write(regs.queue_reg(port, prio, offset), value)
        for addr, value in (global_regs or {}).items():
            await self.write(addr, value)
        await self.write(regs.COMMIT, 1)
        for qpn in qpns:
            await self.qp_install(qpn)
        await self.enable_ports(ports)

    async def check_counters(self):
        # DROP_OVERRUN has a test of its own, so that these runs are judged without it
        for name, addr in self.model.counter_addrs():
            if name.split(".")[-1] == "DROP_OVERRUN":
                continue
            seen = await self.read64(addr)
            expected = self.model.counter(addr)
            if seen != expected:
                self.error(f"counter {name} at 0x{addr:04x}: read {seen}, model {expected}")

    async def finish_ports(self, qpns=(), expect_pfc=False):
        await self.wait_idle()
        await self.drain()
        sent = [len(self.driver.ports[port].sent) for port in range(self.num_ports)]
        self.log.info("frames sent by port %s, %d packets delivered to the host", sent, self.received)
        await self.check_counters()
        await self.check_idle_state(qpns)
        self.check_cnp()
        if not expect_pfc and any(self.port_pfc):
            self.error("PFC frames in a lossy test")
        for key, queue in self.expected.items():
            if queue:
                self.error(f"{len(queue)} packets missing on queue {key}")
        for port in range(self.num_ports):
            unseen = [record for record in self.driver.ports[port].sent
                      if record.outcome is None and not getattr(record, "cut", False)]
            if unseen:
                self.error(f"port {port}: {len(unseen)} frames never reached the model")
        self.check()

    def check_cnp(self):
        # requests of different ports may leave in another order than the model made them
        for port in range(self.num_ports):
            seen = [qpn for qpn, source in self.cnp_seen if source == port]
            model = [qpn for qpn, source in self.model.cnp_requests if source == port]
            if seen != model:
                self.error(f"port {port}: CNP requests for {[hex(q) for q in seen[:6]]} ({len(seen)}), "
                           f"model {[hex(q) for q in model[:6]]} ({len(model)})")


async def check_interrupt(env, cause, name):
    dut = env.dut
    status = await env.read(regs.INT_STATUS)
    if not status >> cause & 1:
        env.error(f"INT_STATUS 0x{status:02x} without {name}")
    if int(dut.irq.value):
        env.error(f"irq high with {name} not enabled")
    await env.write(regs.INT_ENABLE, 1 << cause)
    await ClockCycles(dut.clk, 3)
    if not int(dut.irq.value):
        env.error(f"irq low with {name} pending and enabled")
    await env.write(regs.INT_ENABLE, 0)
    await ClockCycles(dut.clk, 3)
    if int(dut.irq.value):
        env.error(f"irq high with {name} masked")
    await env.write(regs.INT_ENABLE, 1 << cause)
    await env.write(regs.INT_STATUS, 1 << cause)
    await ClockCycles(dut.clk, 3)
    status = await env.read(regs.INT_STATUS)
    if status >> cause & 1 or int(dut.irq.value):
        env.error(f"{name} still pending after its write of one: INT_STATUS 0x{status:02x}, irq "
                  f"{int(dut.irq.value)}")
    await env.write(regs.INT_ENABLE, 0)


def flip(handle, bits):
    """Inverts bits of a memory word and returns the value written, which a read sees only a step later."""
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value
    return value


def data_rows(dut, bank):
    return dut.u_buf.g_bank[bank].u_ram.mem


def find_cells(dut, cells, banks=range(8)):
    """Rows whose 64 data bytes are the given cells, found by their code words' data bits."""
    wanted = {}
    for index, cell in enumerate(cells):
        cell = cell.ljust(64, b"\x00")
        words = tuple(int.from_bytes(cell[8 * k:8 * k + 8], "little") for k in range(8))
        wanted[words] = index
    found = {}
    for bank in banks:
        mem = data_rows(dut, bank)
        for row in range(2048):
            value = int(mem[row].value)
            words = tuple((value >> (72 * k)) & ((1 << 64) - 1) for k in range(8))
            if words in wanted:
                found[wanted[words]] = (bank, row)
    return found


def pointer_rows(dut, kind, bank):
    if kind == "link":
        return dut.u_link.g_bank[bank].u_lram.u_ram.mem
    if kind == "free":
        return dut.u_link.g_bank[bank].u_free.u_ram.mem
    if kind == "descriptor":
        return dut.u_link.u_queue.g_bank[bank].u_dram.u_ram.mem
    raise CheckError(f"no pointer memory {kind}")


def random_frame(rng, qpns, index):
    wire_len = rng.choice([rng.randint(64, 200), rng.randint(64, 1600), rng.randint(1600, 4000), 64])
    length = wire_len - 4
    tags = []
    for _ in range(rng.choice([0, 0, 1, 1, 2])):
        tags.append((rng.choice([packets.TPID_CTAG, packets.TPID_STAG]), rng.randint(0, 7), rng.randint(1, 4000)))
    if rng.random() < 0.7:
        minimum = len(packets.roce(qpns[0], tags=tags, ipv=6)) + 4
        return packets.roce_sized(rng.choice(qpns), max(length, minimum), psn=index, ipv=rng.choice([4, 6]),
                                  tags=tags, dscp=rng.randint(0, 63))
    if rng.random() < 0.5:
        minimum = len(packets.udp_ip(tags=tags)) + 4
        return packets.udp_sized(max(length, minimum), tags=tags, dscp=rng.randint(0, 63), seed=index)
    return packets.raw_l2(length, seed=index)


__all__ = ["PortsEnv", "check_interrupt", "flip", "find_cells", "pointer_rows", "data_rows",
           "random_frame"]
