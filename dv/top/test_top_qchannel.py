import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from kpenv import RESP_OKAY, packets, regs, watchdog
from kpmac import wire_record
from kppower import QPNS, FrameMaker, ListSource, PowerEnv

# edges of clk after a change of qreqn at which the block may act on it
SYNC_EDGES = (2, 3)
SETTLE_PS = 100
EXIT_CREDIT_CYCLES = 64
VALIDS = ("mac_rx_tvalid", "cr_tvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid")
READIES = ("mac_rx_tready", "cr_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")


class Channel:
    """The requester side of the Q-Channel, with the clock controller of the testbench."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(env.rng.random())

    def outputs(self):
        return int(self.dut.qacceptn.value), int(self.dut.qdeny.value)

    async def drive(self, value, label):
        """Changes qreqn between two edges and returns the edge at which qacceptn or qdeny answered."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(self.rng.randint(300, 2700), "ps")
        before = self.outputs()
        dut.qreqn.value = value
        for edge in range(1, 9):
            await RisingEdge(dut.clk)
            await Timer(SETTLE_PS, "ps")
            now = self.outputs()
            if now != before:
                self.env.log.info("%s: qacceptn %d qdeny %d at edge %d after qreqn went %d", label, now[0], now[1],
                                  edge, value)
                if edge not in SYNC_EDGES:
                    self.env.error(f"{label}: the block answered at clk edge {edge} after qreqn changed, "
                                   f"the synchronizer allows edge {SYNC_EDGES[0]} or {SYNC_EDGES[-1]}")
                return now
        self.env.error(f"{label}: no answer within 8 clk edges of qreqn going {value}")
        return before

    async def request_stop(self, label, expect_accept):
        if expect_accept:
            self.env.port_up = False
        accept, deny = await self.drive(0, label)
        if expect_accept and (accept, deny) != (0, 0):
            self.env.error(f"{label}: qacceptn {accept} qdeny {deny}, the quiet block must accept")
        if not expect_accept and (accept, deny) != (1, 1):
            self.env.error(f"{label}: qacceptn {accept} qdeny {deny}, the busy block must deny")
        return accept == 0

    async def end_request(self, label):
        accept, deny = await self.drive(1, label)
        if (accept, deny) != (1, 0):
            self.env.error(f"{label}: qacceptn {accept} qdeny {deny} after qreqn rose")
        self.env.port_up = self.env.enabled_ports != 0

    def check_readies_low(self, label):
        for name in READIES:
            value = int(getattr(self.dut, name).value)
            if value:
                self.env.error(f"{label}: {name} is {value:#x} while stopped")

    async def stop_clock(self, label):
        """Accepted stop: the readies are low, then the controller stops the clock."""
        await ClockCycles(self.dut.clk, 4)
        self.check_readies_low(label)
        await self.env.clock.stop()
        await Timer(200, "ns")
        if int(self.dut.qactive.value):
            valids = ", ".join(f"{name} {int(getattr(self.dut, name).value)}" for name in VALIDS)
            self.env.error(f"{label}: qactive high in a stop with nothing offered ({valids})")

    async def restart(self, label):
        """qactive seen: the controller restarts the clock and ends the stop."""
        await Timer(30, "ns")
        self.env.clock.start()
        await ClockCycles(self.dut.clk, 3)
        self.check_readies_low(f"{label}, clock running again")
        await self.end_request(f"{label}, exit")


async def check_qactive(env, label):
    await Timer(1, "ns")
    if not int(env.dut.qactive.value):
        env.error(f"{label}: qactive low with the clock stopped")


async def quiet_stop(env, channel, label, tries=8):
    # a wrong deny is already an error; the request is repeated so the checks after the stop still run
    for attempt in range(tries):
        if await channel.request_stop(f"{label}, request {attempt + 1}", expect_accept=True):
            await channel.stop_clock(label)
            return True
        await channel.end_request(f"{label}, withdrawn")
        await ClockCycles(env.dut.clk, env.rng.randint(10, 100))
    env.error(f"{label}: no stop accepted in {tries} requests")
    return False


async def manual_read(env, addr, limit=64):
    """A read driven on the bus by hand; returns the edge of the address handshake, data and response."""
    dut = env.dut
    dut.s_axil_araddr.value = addr
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    accepted = None
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            accepted = edge
            break
    dut.s_axil_arvalid.value = 0
    data = resp = None
    for _ in range(limit):
        if accepted is None:
            break
        await RisingEdge(dut.clk)
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            data, resp = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
            break
    await RisingEdge(dut.clk)
    env.axil.read_if.r_channel.clear()
    return accepted, data, resp


async def manual_write(env, addr, value, limit=64):
    dut = env.dut
    dut.s_axil_awaddr.value = addr
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    address_edge = data_edge = None
    for edge in range(1, limit + 1):
        await RisingEdge(dut.clk)
        if address_edge is None and int(dut.s_axil_awready.value):
            address_edge = edge
            dut.s_axil_awvalid.value = 0
        if data_edge is None and int(dut.s_axil_wready.value):
            data_edge = edge
            dut.s_axil_wvalid.value = 0
        if address_edge is not None and data_edge is not None:
            break
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    resp = None
    for _ in range(limit):
        if address_edge is None or data_edge is None:
            break
        await RisingEdge(dut.clk)
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            resp = int(dut.s_axil_bresp.value)
            break
    await RisingEdge(dut.clk)
    env.axil.write_if.b_channel.clear()
    return address_edge, data_edge, resp


async def start_env(dut, seed):
    env = PowerEnv(dut, seed, gated_clock=True)
    source = ListSource()
    env.driver.set_source(0, source)
    await env.bring_up()
    return env, source, Channel(env)


# wake and exit
@cocotb.test()
async def qactive_follows_valids_without_clock(dut):
    """With the clock stopped, each valid input alone raises qactive and its removal lowers it."""
    env, _, channel = await start_env(dut, 720)

    async def body():
        if await quiet_stop(env, channel, "quiet stop"):
            for name in VALIDS:
                signal = getattr(dut, name)
                signal.value = 1
                await Timer(1, "ns")
                if not int(dut.qactive.value):
                    env.error(f"qactive low with {name} high and the clock stopped")
                signal.value = 0
                await Timer(1, "ns")
                if int(dut.qactive.value):
                    env.error(f"qactive still high after {name} fell, with the clock stopped")
            await channel.restart("quiet stop")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def wake_on_mac_valid(dut):
    """A frame offered on port 0 during a stop wakes the block; its first beat is taken in the first cycle after exit."""
    env, _, channel = await start_env(dut, 721)
    maker = FrameMaker(random.Random(721))

    async def body():
        if await quiet_stop(env, channel, "stop before a frame"):
            # the frame's first beat is presented with the clock stopped
            record = wire_record(maker.wire(payload=1024), 0)
            port = env.driver.ports[0]
            record.beat_cycles = []
            port.frame, port.beat, port.valid = record, 0, True
            port.sent.append(record)
            env.driver._drive()
            await check_qactive(env, "mac_rx_tvalid")
            await channel.restart("mac_rx_tvalid")
            await RisingEdge(dut.clk)
            if not (int(dut.mac_rx_tvalid.value) & int(dut.mac_rx_tready.value) & 1):
                env.error("the first beat was not accepted in the first cycle after the exit")
            while record.end_cycle is None:
                await RisingEdge(dut.clk)
            if not (record.outcome and record.outcome.forwarded):
                env.error("the frame offered during the stop is not forwarded by the model")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def wake_on_register_read(dut):
    """A register read offered during a stop wakes the block and is accepted in the first cycle after exit."""
    env, _, channel = await start_env(dut, 722)

    async def body():
        if await quiet_stop(env, channel, "stop before a read"):
            dut.s_axil_araddr.value = regs.ID
            dut.s_axil_arvalid.value = 1
            await check_qactive(env, "s_axil_arvalid")
            await channel.restart("s_axil_arvalid")
            accepted, data, resp = await manual_read(env, regs.ID)
            expected = 0x4B500000 | env.num_ports
            env.log.info("read after exit: address taken at edge %s, data %s, response %s", accepted,
                         None if data is None else hex(data), resp)
            if accepted != 1:
                env.error(f"the read address was taken at edge {accepted} after the exit, not in the first cycle")
            if data != expected or resp != RESP_OKAY:
                env.error(f"ID read after the exit returned {data} with response {resp}, expected 0x{expected:08x}")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def wake_on_register_write(dut):
    """A register write offered during a stop wakes the block and is accepted in the first cycle after exit."""
    env, _, channel = await start_env(dut, 723)

    async def body():
        if await quiet_stop(env, channel, "stop before a write"):
            dut.s_axil_awaddr.value = regs.SLEEP_IDLE
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wdata.value = 77
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_wvalid.value = 1
            await check_qactive(env, "s_axil_awvalid and s_axil_wvalid")
            await channel.restart("s_axil_awvalid and s_axil_wvalid")
            address_edge, data_edge, resp = await manual_write(env, regs.SLEEP_IDLE, 77)
            env.model.write(regs.SLEEP_IDLE, 77)
            env.log.info("write after exit: address at edge %s, data at edge %s, response %s", address_edge,
                         data_edge, resp)
            if address_edge != 1 or data_edge != 1:
                env.error(f"the write was taken at edges {address_edge} and {data_edge} after the exit, "
                          f"not in the first cycle")
            if resp != RESP_OKAY:
                env.error(f"write after the exit answered {resp}")
            value = await env.read(regs.SLEEP_IDLE)
            if value != 77:
                env.error(f"SLEEP_IDLE reads {value} after the write at the exit")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def wake_on_credit_return(dut):
    """A credit return offered during a stop wakes the block and is accepted within 64 cycles of the exit."""
    env, source, channel = await start_env(dut, 724)
    maker = FrameMaker(random.Random(724))

    async def body():
        # a packet whose credit the host keeps until the block is stopped
        env.credit_hold = True
        source.records.append(wire_record(maker.wire(payload=256, qpn=QPNS[0]), 0))
        while not env.credit_queue:
            await ClockCycles(dut.clk, 16)
        await ClockCycles(dut.clk, 100)
        qpn, gen, cells = env.credit_queue.popleft()
        env.credit_hold = False

        if await quiet_stop(env, channel, "stop before a credit return"):
            dut.cr_tdata.value = (cells << 32) | (gen << 24) | qpn
            dut.cr_tvalid.value = 1
            await check_qactive(env, "cr_tvalid")
            await channel.restart("cr_tvalid")
            accepted = None
            for edge in range(1, 4 * EXIT_CREDIT_CYCLES):
                await RisingEdge(dut.clk)
                if int(dut.cr_tready.value):
                    accepted = edge
                    break
            dut.cr_tvalid.value = 0
            if accepted is not None:
                env.model.credit_return(qpn, gen, cells)
            env.log.info("credit return taken at edge %s after the exit", accepted)
            if accepted is None or accepted > EXIT_CREDIT_CYCLES:
                env.error(f"the credit return was taken at edge {accepted} after the exit, "
                          f"later than {EXIT_CREDIT_CYCLES} cycles")
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


# denied requests
async def denied(env, channel, label):
    """A request the busy block must deny; qdeny holds while qreqn stays low, then falls."""
    await channel.request_stop(f"{label}, request", expect_accept=False)


async def withdraw(env, channel, label, hold_cycles=0):
    for _ in range(hold_cycles):
        await RisingEdge(env.dut.clk)
        accept, deny = channel.outputs()
        if (accept, deny) != (1, 1):
            env.error(f"{label}: qacceptn {accept} qdeny {deny} while the denied request is held")
            break
    await channel.end_request(f"{label}, withdrawn")


async def final_stop(env, channel, label):
    await env.drain()
    if await quiet_stop(env, channel, f"{label}, quiet again"):
        await channel.restart(f"{label}, quiet again")


@cocotb.test()
async def stop_denied_during_frame(dut):
    """A request while a jumbo frame is arriving is denied, the frame is kept whole."""
    env, source, channel = await start_env(dut, 725)
    label = "frame in flight"

    async def body():
        record = wire_record(packets.with_fcs(packets.roce_sized(QPNS[1], 9000, psn=5)), 0)
        source.records.append(record)
        while len(record.beat_cycles) < 8:
            await RisingEdge(dut.clk)
        await denied(env, channel, label)
        env.port_up = True
        await withdraw(env, channel, label)
        while record.end_cycle is None:
            await RisingEdge(dut.clk)
        if not (record.outcome and record.outcome.forwarded):
            env.error("the frame received across the denied request is not forwarded by the model")
        await final_stop(env, channel, label)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def stop_denied_with_buffer_held(dut):
    """A request while the stalled host leaves a packet in the buffer is denied until qreqn rises."""
    env, source, channel = await start_env(dut, 726)
    maker = FrameMaker(random.Random(726))
    label = "packet in the buffer"

    async def body():
        env.host.pause = True
        record = wire_record(maker.wire(payload=2048), 0)
        source.records.append(record)
        while record.end_cycle is None:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 200)
        used = await env.read(regs.BUF_USED)
        env.log.info("BUF_USED %d before the request", used)
        await denied(env, channel, label)
        await withdraw(env, channel, label, hold_cycles=300)
        env.host.pause = False
        await final_stop(env, channel, label)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def stop_denied_with_read_open(dut):
    """A request while a read response waits for rready is denied."""
    env, _, channel = await start_env(dut, 727)
    label = "register read open"

    async def body():
        sink = env.axil.read_if.r_channel
        sink.pause = True
        read = cocotb.start_soon(env.read(regs.ID))
        for _ in range(64):
            await RisingEdge(dut.clk)
            if int(dut.s_axil_rvalid.value):
                break
        else:
            env.error("no read response while rready is held low")
        await ClockCycles(dut.clk, 4)
        await denied(env, channel, label)
        await withdraw(env, channel, label, hold_cycles=100)
        sink.pause = False
        value = await read
        if value != 0x4B500000 | env.num_ports:
            env.error(f"ID read across the denied request returned 0x{value:08x}")
        await final_stop(env, channel, label)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def stop_denied_with_cnp_pending(dut):
    """A request while a CNP request waits for cnp_tready is denied."""
    env, source, channel = await start_env(dut, 728)
    label = "CNP pending"

    async def body():
        env.cnp_ready_busy = 1.0
        frame = packets.roce(QPNS[2], psn=9, ecn=3, payload=bytes(100))
        record = wire_record(packets.with_fcs(frame), 0)
        source.records.append(record)
        while not int(dut.cnp_tvalid.value):
            await RisingEdge(dut.clk)
            if record.end_cycle is not None and env.cycle - record.end_cycle > 400:
                env.error("no CNP request 400 cycles after a CE frame of a known QP")
                break
        await env.drain()
        await denied(env, channel, label)
        await withdraw(env, channel, label, hold_cycles=100)
        env.cnp_ready_busy = 0.0
        await final_stop(env, channel, label)
        await env.finish(qpns=QPNS)

    await watchdog(body(), 200000)


@cocotb.test()
async def stop_denied_with_pfc_pending(dut):
    """A request while an XON waits for its grant, with the buffer already empty, is denied."""
    env, source, channel = await start_env(dut, 729)
    maker = FrameMaker(random.Random(729), qpns=QPNS[:2])
    label = "PFC request pending"

    async def body():
        env.pfc_lossless = True
        await env.write(regs.port_reg(0, regs.P_CFG), 1 << 8)
        await env.write(regs.port_reg(0, regs.P_MAC_LO), 0xCCDD0001)
        await env.write(regs.port_reg(0, regs.P_MAC_HI), 0x02AA)
        await env.write(regs.port_reg(0, regs.P_HEADROOM), 1200)
        await env.write(regs.queue_reg(0, 0, regs.Q_XOFF), 40)
        await env.write(regs.queue_reg(0, 0, regs.Q_XON), 20)
        await env.write(regs.COMMIT, 1)

        # priority 0 of port 0 crosses XOFF with the host stalled
        env.host.pause = True
        frames = env.pfc_by_port[0]
        while not frames:
            if not source.records:
                source.records.append(wire_record(maker.wire(payload=1024), 0))
            await ClockCycles(dut.clk, 16)
        source.records.clear()
        while env.driver.ports[0].frame is not None:
            await RisingEdge(dut.clk)

        # the drained queue asks for an XON, which the MAC does not grant yet
        env.pfc_grant_hold = True
        await env.drain()
        for _ in range(2000):
            if int(dut.pfc_req.value) & 1:
                break
            await RisingEdge(dut.clk)
        else:
            env.error("no XON request after the paused queue drained")
        await denied(env, channel, label)
        await withdraw(env, channel, label, hold_cycles=100)
        env.pfc_grant_hold = False
        await ClockCycles(dut.clk, 200)
        xon = [frame for _, frame in frames[1:] if frame["enables"] & 1 and not frame["times"][0]]
        if not xon:
            env.error("no XON frame after the grant")
        await final_stop(env, channel, label)
        env.count_pfc_frames()
        await env.finish(qpns=QPNS, expect_pfc=True)

    await watchdog(body(), 200000)
