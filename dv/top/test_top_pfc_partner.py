import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import watchdog
from kppartner import (QP_OVERRIDE, OVERRIDE_PRIO, PartnerEnv, Traffic, bring_up, check_stamped, finish_lossless,
                       mixed_stalls, zero_loss)
from pfccases import crossing_at_refresh

NUM_CELLS_USABLE = 16384 - 256
WIRE_RATE = 37.5
MAX_FRAME = 9216
LOSSLESS = (3, 4)
FLOOR = 64
XOFF = 400
XON = 200
SHARED_POOL = 6000
ALPHA = 7
PAUSE_QUANTA = 0x2000
REFRESH = 8000
CABLE = 100

# every lossless priority crosses XOFF and XON at least this often in a zero-loss case
MIN_CROSSINGS = 10
MIN_CROSSINGS_LONGEST = 4

# response delays: none, and the longest whose headroom by the sizing rule still fits the buffer
RESPONSE_SHORTEST = 0
RESPONSE_LONGEST = PartnerEnv.largest_response(NUM_CELLS_USABLE - 8 * FLOOR - SHARED_POOL, len(LOSSLESS),
                                               MAX_FRAME, CABLE, WIRE_RATE)


def make_env(dut, seed, response, lossless=LOSSLESS, refresh=REFRESH, grant_delay=None):
    env = PartnerEnv(dut, seed, 1, lossless, response, CABLE, PAUSE_QUANTA, refresh, grant_delay=grant_delay)
    headroom = PartnerEnv.headroom(len(lossless), MAX_FRAME, response, CABLE, WIRE_RATE)
    env.log.info("response delay %d cycles, cable %d cycles, headroom %d cells for %d lossless priorities",
                 response, CABLE, headroom, len(lossless))
    return env, headroom


async def setup(env, headroom, **extra):
    config = dict(shared_pool=SHARED_POOL, floor=FLOOR, xoff=XOFF, xon=XON, alpha=ALPHA, max_frame=MAX_FRAME,
                  headroom=headroom, refresh=REFRESH, pause_quanta=PAUSE_QUANTA)
    config.update(extra)
    await bring_up(env, ports=(0,), **config)


async def zero_loss_case(dut, seed, response, minimum, traffic_cycles, bound, busy=0.6, run=(300, 3000),
                         stall=(1500, 3000), telem=False):
    env, headroom = make_env(dut, seed, response)
    rng = random.Random(seed)
    traffic = Traffic(rng, MAX_FRAME)

    async def body():
        await setup(env, headroom, telem=telem)
        stalls = mixed_stalls(rng, busy, run, stall)
        await zero_loss(env, traffic, (0,), minimum, traffic_cycles, stalls)
        if telem:
            check_stamped(env)
        await finish_lossless(env, minimum)

    await watchdog(body(), bound)


@cocotb.test()
async def lossless_partner_zero_loss(dut):
    """Shortest partner response: random short and long host stalls, lossless 3 and 4 with lossy 0 beside."""
    await zero_loss_case(dut, 501, RESPONSE_SHORTEST, MIN_CROSSINGS, 120000, 200000)


@cocotb.test()
async def override_pauses_received_priority(dut):
    """Frames received on priority 3 for a QP scheduled on 5: PFC pauses 3 at the exact crossing frame, never 5."""
    env, headroom = make_env(dut, 503, RESPONSE_SHORTEST)
    traffic = Traffic(random.Random(503), MAX_FRAME)

    async def body():
        # scheduling priority 5 is never served, so priority 3 holds every cell it was charged
        await setup(env, headroom, quanta={OVERRIDE_PRIO: 0})
        cells = -(-(1024 + 4) // 64)
        count = (FLOOR + XOFF) // cells + 8
        for _ in range(count):
            env.partners[0].add(3, traffic.roce(QP_OVERRIDE, 3, length=1024))
        await env.pending_partner()
        await ClockCycles(dut.clk, 2000)
        if not env.model.known_xoff(0, 3):
            env.error(f"the model does not hold priority 3 in XOFF at {env.model.queues[3].occupancy} cells")
        paused = [pfc for *_, pfc in env.pfc_log[0] if pfc["times"][3]]
        if not paused:
            env.error(f"no PFC frame paused priority 3 after {count} frames of {cells} cells, XOFF above "
                      f"{FLOOR + XOFF} cells")
        if any((pfc["enables"] >> OVERRIDE_PRIO) & 1 for *_, pfc in env.pfc_log[0]):
            env.error("a PFC frame names the scheduling priority of the override")
        exact = [c for c in env.crossings if c.prio == 3]
        if len({c.record for c in exact}) != 1:
            env.error("the crossing frame of priority 3 is not determined")
        await env.write(0x040 + 4 * OVERRIDE_PRIO, 2048)
        await env.drain_driven(quiet_cycles=20000)
        await finish_lossless(env, paused=False)

    await watchdog(body(), 120000)


@cocotb.test()
async def crossing_at_refresh_expiry(dut):
    """Lossless priorities cross XOFF around the refresh expiry of priority 3, held in XOFF: one frame each."""
    await crossing_at_refresh(dut, make_env, setup, max_frame=MAX_FRAME, floor=FLOOR, xoff=XOFF)


@cocotb.test()
async def host_stage_read_ahead(dut):
    """With the host stalled, the block releases at most 16 cells ahead of it, so CHARGED stays within 16 cells."""
    env, headroom = make_env(dut, 507, RESPONSE_SHORTEST)
    traffic = Traffic(random.Random(507), MAX_FRAME)

    async def body():
        await setup(env, headroom)
        env.host.pause = True
        plan = [(4, 8000), (3, 200), (3, 1500), (0, 700), (4, 100), (3, 3000), (0, 64)]
        for prio, length in plan:
            if prio:
                env.partners[0].add(prio, traffic.roce(traffic.lossless_qp(prio), prio, length=length))
            else:
                env.partners[0].add(0, traffic.lossy(length))
            await env.pending_partner()
            await ClockCycles(dut.clk, 400)
            charged = await env.read(0x078)
            held = sum(high.occupancy for high in env.model.high.values())
            env.log.info("after a frame of %d bytes on priority %d: CHARGED %d, charged by the model %d, head %s",
                         length, prio, charged, held, env.model.head)
            if not 0 <= held - charged <= 16:
                env.error(f"CHARGED {charged} with {held} cells charged and none taken by the host: "
                          f"{held - charged} cells released ahead, at most 16 allowed")
        env.host.pause = False
        await env.drain_driven(quiet_cycles=20000)
        await finish_lossless(env, paused=False, crossed=False)

    await watchdog(body(), 60000)


@cocotb.test()
async def lossless_partner_zero_loss_telem(dut):
    """The zero-loss case with the same traffic and TELEM.EN set, so that every packet carries a trailer."""
    await zero_loss_case(dut, 501, RESPONSE_SHORTEST, MIN_CROSSINGS, 120000, 200000, telem=True)
