import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import regs, watchdog
from kppartner import QP_PLAIN, XOFF_LIMIT, PartnerEnv, Traffic, finish_lossless
from pfccases import wait_until

PORT = 0
PRIO = 3
XOFF = 3
FRAMES = 4
FRAME = 120
FRAME_CELLS = 2
SHARED_POOL = 2000
PAUSE_QUANTA = 0x2000
REFRESH = 2000
CABLE = 100
HOLD_REFRESHES = 3


class FloorZeroEnv(PartnerEnv):
    """The partner environment with every pause lapse of the partner kept."""

    def __init__(self, dut, seed):
        num_ports = len(dut.mac_rx_tvalid)
        super().__init__(dut, seed, num_ports, (PRIO,), 0, CABLE, PAUSE_QUANTA, REFRESH, grant_delay=lambda _: 0)
        self.grant_delay_max = 0
        self.lapse_log = []
        self.requests = []
        self.last_takes = []

    def partner_lapse(self, port, prio, cycle, cause):
        self.lapse_log.append((port, prio, cycle, cause))
        super().partner_lapse(port, prio, cycle, cause)

    async def watch_cycles(self):
        """Cycles, as the PFC log counts them, in which pfc_req of the port rises and the host takes a last beat."""
        dut = self.dut
        requested = False
        while True:
            await RisingEdge(dut.clk)
            if self.in_reset:
                requested = False
                continue
            cycle = self.cycle
            request = bool((int(dut.pfc_req.value) >> PORT) & 1)
            if request and not requested:
                self.requests.append(cycle)
            requested = request
            if int(dut.host_tvalid.value) and int(dut.host_tready.value) and int(dut.host_tlast.value):
                self.last_takes.append(cycle)


async def setup(env, headroom):
    """Port 0 priority 3 lossless with only XOFF set; FLOOR and XON are never written."""
    await env.reset()
    await env.wait_init()
    await env.write(regs.SHARED_POOL, SHARED_POOL)
    await env.write(regs.INT_ENABLE, 1 << regs.INT_LOSSLESS_DROP)
    await env.write(regs.DRR_QUANTUM + 4 * PRIO, 0)
    await env.write(regs.queue_reg(PORT, PRIO, regs.Q_XOFF), XOFF)
    await env.write(regs.port_reg(PORT, regs.P_CFG), 1 << (8 + PRIO))
    await env.write(regs.port_reg(PORT, regs.P_HEADROOM), headroom)
    await env.write(regs.port_reg(PORT, regs.P_PAUSE_QUANTA), PAUSE_QUANTA)
    await env.write(regs.port_reg(PORT, regs.P_REFRESH), REFRESH)
    for port in range(env.num_ports):
        await env.write(regs.port_reg(port, regs.P_MAC_LO), env.port_macs[port] & 0xFFFFFFFF)
        await env.write(regs.port_reg(port, regs.P_MAC_HI), env.port_macs[port] >> 32)
    await env.write(regs.COMMIT, 1)
    await env.qp_install(QP_PLAIN)
    await env.enable_ports((1 << env.num_ports) - 1)

    for name, offset in (("FLOOR", regs.Q_FLOOR), ("XON", regs.Q_XON)):
        seen = await env.read(regs.queue_reg(PORT, PRIO, offset))
        expected = env.model.regs[regs.queue_reg(PORT, PRIO, offset)]
        if seen != expected or expected:
            env.error(f"{name} of queue ({PORT}, {PRIO}) reads {seen}, the model holds {expected}, 0 expected")


def xoff_frame(pfc):
    return bool(pfc["times"] and pfc["times"][PRIO])


def xon_frame(pfc):
    return pfc["times"] is not None and (pfc["enables"] >> PRIO) & 1 and not pfc["times"][PRIO]


@cocotb.test()
async def xon_with_floor_and_xon_zero(dut):
    """A lossless queue with FLOOR and XON at 0 is paused above XOFF and sends an XON once it is empty."""
    env = FloorZeroEnv(dut, 541)
    headroom = PartnerEnv.headroom(1, 9216, 0, CABLE, env.wire_rate)
    traffic = Traffic(random.Random(541), 9216)
    partner = env.partners[PORT]
    qid = 8 * PORT + PRIO

    async def body():
        await setup(env, headroom)
        cocotb.start_soon(env.watch_cycles())

        # four frames of two cells with nothing read
        for _ in range(FRAMES):
            partner.add(PRIO, traffic.roce(QP_PLAIN, PRIO, length=FRAME), in_flight=True)
        await env.pending_partner()
        while env.driver.busy():
            await RisingEdge(dut.clk)
        records = env.driver.ports[PORT].sent[-FRAMES:]
        charges = [record.outcome.charge if record.outcome else None for record in records]
        if charges != [FRAME_CELLS] * FRAMES:
            env.error(f"charges {charges}, {FRAME_CELLS} cells each expected")
        if not await wait_until(env, lambda: any(xoff_frame(entry[3]) for entry in env.pfc_log[PORT]), 2000, 1):
            env.error("no XOFF for priority 3 within 2000 cycles of the frames")
            env.check()
        model_queue = env.model.queues[qid]
        occupancy = model_queue.pfc_occupancy
        env.log.info("XOFF with %d cells in the queue, %d of them in headroom", occupancy, model_queue.hdrm_used)
        if occupancy <= XOFF:
            env.error(f"XOFF sent with {occupancy} cells, at most the XOFF level of {XOFF}")

        # paused for some refresh periods
        await ClockCycles(dut.clk, HOLD_REFRESHES * REFRESH)
        refreshes = sum(1 for entry in env.pfc_log[PORT] if xoff_frame(entry[3]))
        if refreshes < HOLD_REFRESHES:
            env.error(f"{refreshes} XOFF frames in {HOLD_REFRESHES} refresh periods in XOFF")
        if not partner.paused(PRIO):
            env.error("the partner is not paused while the queue holds its cells")

        # drain
        frames_before = len(env.pfc_log[PORT])
        drain = env.cycle
        await env.write(regs.DRR_QUANTUM + 4 * PRIO, 2048)
        if not await wait_until(env, lambda: env.received >= FRAMES and not env.model.high[qid].occupancy, 4000, 1):
            env.error(f"{env.received} of {FRAMES} packets at the host 4000 cycles after the drain started")
        last_take = env.last_takes[-1] if env.last_takes else drain

        # one XON, after refreshes only
        def xon_index():
            return next((index for index in range(frames_before, len(env.pfc_log[PORT]))
                         if xon_frame(env.pfc_log[PORT][index][3])), None)

        await wait_until(env, lambda: xon_index() is not None, 4 * REFRESH, 1)
        index = xon_index()
        since_drain = env.pfc_log[PORT][frames_before:]
        if index is None:
            kinds = ["XOFF" if xoff_frame(entry[3]) else hex(entry[3]["enables"] or 0) for entry in since_drain]
            env.error(f"no XON for priority 3 within {4 * REFRESH} cycles of the empty queue, frames since the drain "
                      f"{kinds}")
            end = grant = last_take
            index = len(env.pfc_log[PORT]) - 1
        else:
            end, grant, request, pfc = env.pfc_log[PORT][index]
            env.log.info("drain from cycle %d, last packet taken in cycle %d, XON requested in cycle %d and granted "
                         "in cycle %d", drain, last_take, request, grant)
            if request - last_take > XOFF_LIMIT:
                env.error(f"XON requested in cycle {request}, {request - last_take} cycles after the host took the "
                          f"last packet of the queue, {XOFF_LIMIT} allowed")
            if pfc["enables"] != 1 << PRIO or any(pfc["times"]):
                env.error(f"XON frame with enables 0x{pfc['enables']:x} and times {pfc['times']}")
            if any(not xoff_frame(entry[3]) for entry in env.pfc_log[PORT][frames_before:index]):
                env.error("a frame without the XOFF of priority 3 before the XON")

        # idle after it
        while env.credit_queue or int(dut.cr_tvalid.value):
            await ClockCycles(dut.clk, 16)
        await ClockCycles(dut.clk, 200)
        idle_from = env.cycle
        active = []
        for _ in range(2 * REFRESH):
            await RisingEdge(dut.clk)
            if int(dut.qactive.value):
                active.append(env.cycle)
        if active:
            env.error(f"qactive high in {len(active)} of {2 * REFRESH} idle cycles from cycle {idle_from}, first in "
                      f"cycle {active[0]}")
        await ClockCycles(dut.clk, REFRESH)
        after = [entry for entry in env.pfc_log[PORT][index + 1:] if entry[1] > grant]
        late = [cycle for cycle in env.requests if cycle > grant]
        if after or late:
            refreshes = sum(1 for entry in after if xoff_frame(entry[3]))
            env.error(f"{len(after)} PFC frames granted after cycle {grant}, {refreshes} of them with XOFF, and "
                      f"requests in cycles {late[:4]}")
        lapses = [entry for entry in env.lapse_log if entry[:2] == (PORT, PRIO)]
        if partner.paused(PRIO):
            env.error(f"the partner still pauses priority 3 {3 * REFRESH} cycles after cycle {grant}")
        elif not lapses or lapses[-1][3] != "XON" or lapses[-1][2] < end:
            env.error(f"the partner's pause did not end with the XON frame (lapses {lapses})")

        # a queue that never left XOFF is taken out by its lossless bit, so the final checks can run
        if env.model.high[qid].xoff or env.model.certain[qid].xoff or env.model.queues[qid].xoff:
            env.error("the model holds the empty queue in XOFF")
        if any(xoff_frame(entry[3]) for entry in env.pfc_log[PORT][-1:]):
            await env.write(regs.port_reg(PORT, regs.P_CFG), 0)
            await ClockCycles(dut.clk, 500)

        await finish_lossless(env, ports=(PORT,))

    await watchdog(body(), 120000 if env.num_ports == 1 else 200000)
