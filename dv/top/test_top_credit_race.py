import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpenv import KpEnv, packets, watchdog

QPN = 0x000901
# 100 Gb/s at 333 MHz, and a 64-byte frame with preamble, SFD and gap
WIRE_BYTES_PER_CYCLE = 37.5
FRAME_WIRE_BYTES = 84


def line_rate_pauses():
    """Pauses the MAC so that one-beat frames arrive at 100 Gb/s, not one every cycle."""
    credit = FRAME_WIRE_BYTES
    while True:
        credit = min(credit + WIRE_BYTES_PER_CYCLE, FRAME_WIRE_BYTES + WIRE_BYTES_PER_CYCLE)
        if credit >= FRAME_WIRE_BYTES:
            credit -= FRAME_WIRE_BYTES
            yield False
        else:
            yield True


async def interleaved_credits(env, rng, state):
    """Credit returns placed a few cycles after each frame's last beat at the MAC."""
    dut = env.dut
    due = []
    busy = None
    while state["run"]:
        await RisingEdge(dut.clk)
        if busy is not None:
            state["wait_cycles"] += 1
        if busy is not None and int(dut.cr_tready.value):
            state["returns"] += 1
            env.model.credit_return(*busy)
            env.credits_returned += 1
            busy = None
            dut.cr_tvalid.value = 0
        if int(dut.mac_rx_tvalid.value) and int(dut.mac_rx_tready.value) and int(dut.mac_rx_tlast.value):
            due.append(env.cycle + rng.randint(*state["offset"]))
        if busy is None and due and due[0] <= env.cycle and env.credit_queue:
            due.pop(0)
            qpn, gen, cells = env.credit_queue.popleft()
            # one return may carry the cells of several packets
            while env.credit_queue and rng.random() < 0.3 and env.credit_queue[0][:2] == (qpn, gen):
                cells += env.credit_queue.popleft()[2]
            busy = (qpn, gen, cells)
            dut.cr_tdata.value = (cells << 32) | (gen << 24) | qpn
            dut.cr_tvalid.value = 1
        elif due and due[0] <= env.cycle - 16:
            due.pop(0)
    dut.cr_tvalid.value = 0


@cocotb.test()
async def line_rate_credit_interleave(dut):
    """64-byte frames of one QP at line rate with credit returns near the header events."""
    env = KpEnv(dut, seed=91)
    rng = random.Random(91)

    async def body():
        await env.bring_up(qpns=[QPN])
        env.mac.set_pause_generator(line_rate_pauses())
        env.credit_hold = True
        state = {"run": True, "offset": (1, 4), "returns": 0, "wait_cycles": 0}
        task = cocotb.start_soon(interleaved_credits(env, rng, state))
        psn = 0
        for phase, offset in enumerate([(1, 4), (0, 8), (3, 12), (1, 4)]):
            state["offset"] = offset
            for _ in range(1200):
                await env.send(packets.roce_sized(QPN, 60, psn=psn))
                psn += 1
            await env.wait_mac()
            # checkpoint with the host stalled: the occupancy is charged minus returned
            env.host.pause = True
            await ClockCycles(dut.clk, 200)
            await env.check_qps([QPN])
            env.log.info("checkpoint %d: QP occupancy %d in the model, %d interleaved returns in %d valid cycles",
                         phase, env.model.qps[QPN & 0xFFF].occ, state["returns"], state["wait_cycles"])
            env.host.pause = False
        while env.pending() or env.credit_queue:
            # frames have stopped, so return the rest directly
            await ClockCycles(dut.clk, 16)
            if not env.pending():
                break
        state["run"] = False
        await task
        env.credit_hold = False
        await env.finish(qpns=[QPN])

    await watchdog(body(), 1000000)
