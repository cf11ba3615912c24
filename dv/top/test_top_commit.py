import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog

QPNS = (0x000B11, 0x000B12, 0x010B13, 0x000B14)
FILLER_PRIO = 7
# frames of one wave start this far apart, port after port, so that admissions never meet
PORT_STAGGER = 80
WAVE = 600
WAVES = 48
COMMITS = {12: "new", 24: "old", 36: "new"}


def threshold_sets(ports):
    """Two complete shadowed sets: generous and unmarked, or tight and marking."""
    old = {regs.SHARED_POOL: 6000, regs.QP_ECN_MIN: 0x7FFF, regs.QP_ECN_MAX: 0x7FFF, regs.QP_ECN_SLOPE: 0}
    new = {regs.SHARED_POOL: 175 * ports, regs.QP_ECN_MIN: 10, regs.QP_ECN_MAX: 120, regs.QP_ECN_SLOPE: 400}
    for port in range(ports):
        old[regs.port_reg(port, regs.P_HEADROOM)] = 0
        new[regs.port_reg(port, regs.P_HEADROOM)] = 0
        for prio in range(3):
            old.update({
                regs.queue_reg(port, prio, regs.Q_FLOOR): 8,
                regs.queue_reg(port, prio, regs.Q_ALPHA): 2,
                regs.queue_reg(port, prio, regs.Q_ECN_MIN): 0x7FFF,
                regs.queue_reg(port, prio, regs.Q_ECN_MAX): 0x7FFF,
                regs.queue_reg(port, prio, regs.Q_ECN_SLOPE): 0,
            })
            new.update({
                regs.queue_reg(port, prio, regs.Q_FLOOR): 30 + 10 * prio,
                # -2 and -1: a quarter or half of the free shared pool
                regs.queue_reg(port, prio, regs.Q_ALPHA): 0xE + prio % 2,
                regs.queue_reg(port, prio, regs.Q_ECN_MIN): 5 + 7 * prio + port,
                regs.queue_reg(port, prio, regs.Q_ECN_MAX): 90 + 20 * port,
                regs.queue_reg(port, prio, regs.Q_ECN_SLOPE): 300 + 150 * prio,
            })
    return old, new


@cocotb.test()
async def shadowed_sets_committed_in_traffic(dut):
    """COMMIT between two waves of frames: every decision takes wholly the old or wholly the new set."""
    env = PortsEnv(dut, seed=581)
    rng = random.Random(581)
    ports = env.num_ports
    old, new = threshold_sets(ports)
    tags = {prio: ((packets.TPID_CTAG, prio, 3),) for prio in range(3)}

    async def body():
        queue_regs = {(port, FILLER_PRIO, regs.Q_FLOOR): 400 for port in range(ports)}
        await env.bring_up(qpns=QPNS[:ports], shared_pool=old[regs.SHARED_POOL], alpha=2, floor=8,
                           port_regs={regs.P_CFG: FILLER_PRIO << 1}, queue_regs=queue_regs,
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        for addr, value in old.items():
            await env.write(addr, value)
        await env.write(regs.COMMIT, 1)

        # host stalled behind a strict-priority filler, credits held, so every occupancy is known
        env.keep_delivered = True
        env.host.pause = True
        env.credit_hold = True
        env.queue_frame(packets.udp_sized(9000, seed=7), 0)
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)

        start = env.cycle + 100
        records = []
        for wave in range(WAVES):
            for port in range(ports):
                prio = rng.randrange(3)
                frame = packets.roce_sized(QPNS[port], rng.randint(60, 900), psn=wave, tags=tags[prio],
                                           ecn=rng.choice([1, 2, 2, 0]))
                record = env.queue_frame(frame, port, not_before=start + wave * WAVE + port * PORT_STAGGER)
                record.wave = wave
                records.append(record)

        # the new set lands in the shadow while the old one decides
        for wave in range(WAVES):
            target = COMMITS.get(wave)
            if target is None:
                continue
            values = new if target == "new" else old
            while env.cycle < start + (wave - 6) * WAVE:
                await ClockCycles(dut.clk, 16)
            for addr, value in values.items():
                await env.write(addr, value)
            for addr, value in list(values.items())[:6]:
                if await env.read(addr) != value:
                    env.error(f"0x{addr:04x} does not read back its shadow before COMMIT")
            # commit in the quiet part of the wave before, after every admission of it
            while env.cycle < start + wave * WAVE - WAVE // 4:
                await RisingEdge(dut.clk)
            written = env.cycle
            await env.write(regs.COMMIT, 1)
            env.log.info("COMMIT of the %s set before wave %d, cycles %d to %d", target, wave, written, env.cycle)
            last_header = max((record.start_cycle or 0) for record in records if record.wave == wave - 1)
            if last_header + 8 * 10 > written:
                env.error(f"COMMIT at cycle {written} too close to the frame started at {last_header}")
            if any(record.start_cycle is not None for record in records if record.wave == wave):
                env.error(f"wave {wave} started before its COMMIT")
        await env.wait_idle()

        # both sets decided something, and the new one dropped and marked
        phases = {}
        for record in records:
            phase = "new" if 12 <= record.wave < 24 or record.wave >= 36 else "old"
            counts = phases.setdefault(phase, {"admitted": 0, "dropped": 0, "marked": 0})
            if record.outcome.admitted:
                counts["admitted"] += 1
                counts["marked"] += int(record.outcome.meta.mark)
            else:
                counts["dropped"] += 1
        env.log.info("decisions by set: %s", phases)
        if not phases["new"]["dropped"] or not phases["new"]["marked"] or not phases["old"]["admitted"]:
            env.error(f"the two sets do not differ in what they decide: {phases}")

        env.host.pause = False
        env.credit_hold = False
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 1500000)
