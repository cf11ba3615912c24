import random

import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog
from xwatch import OutputWatch

QPNS = (0x000E01, 0x000E02, 0x010E03, 0x000E04)
FILLER_PRIO = 7
LOSSLESS_PRIO = 1
MARK_PRIO = 0
IDLE_CYCLES = 4000


def tagged(prio):
    return ((packets.TPID_CTAG, prio, 10),)


def port_frames(rng, port, qpn):
    """Mixed frames of one port while the host is stalled: one ICRC failure, ECT frames and a lossless burst."""
    frames = []
    psn = 100 * port
    for length in (60, 333, 1500):
        frames.append(("raw", packets.raw_l2(length, seed=port + length)))
    for length in (rng.randint(60, 200), rng.randint(500, 1400), 2500):
        psn += 1
        frames.append(("roce", packets.roce_sized(qpn, length, psn=psn, ipv=rng.choice([4, 6]))))
    psn += 1
    frames.append(("bad_icrc", packets.roce_sized(qpn, rng.randint(100, 900), psn=psn, bad_icrc=True)))
    for _ in range(4):
        psn += 1
        frames.append(("ect", packets.roce_sized(qpn, rng.randint(200, 700), psn=psn, ecn=2, tags=tagged(MARK_PRIO))))
    for _ in range(4):
        psn += 1
        frames.append(("lossless", packets.roce_sized(qpn, 700, psn=psn, tags=tagged(LOSSLESS_PRIO))))
    rng.shuffle(frames)
    return frames


@cocotb.test()
async def x_start_idle(dut):
    """From an unknown start, every control output is known in each cycle after reset, through QP init and idle."""
    env = PortsEnv(dut, seed=611)
    watch = OutputWatch(env)

    async def body():
        cocotb.start_soon(watch.run())
        await env.reset()
        await env.wait_init()
        await ClockCycles(dut.clk, IDLE_CYCLES)
        watch.report()
        env.check()

    await watchdog(body(), 200000)


@cocotb.test()
async def mixed_traffic(dut):
    """RoCEv2 and non-IP frames of mixed lengths on every port, an ICRC failure, XOFF of a lossless priority and CE marks."""
    env = PortsEnv(dut, seed=612)
    rng = random.Random(612)
    ports = env.num_ports

    async def body():
        port_regs = {regs.P_CFG: (1 << (8 + LOSSLESS_PRIO)) | (FILLER_PRIO << 1), regs.P_HEADROOM: 200}
        global_regs = {regs.STRICT_MASK: 1 << FILLER_PRIO}
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, FILLER_PRIO, regs.Q_FLOOR)] = 400
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XOFF)] = 20
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XON)] = 5
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_MIN)] = 0
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_MAX)] = 8
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_SLOPE)] = 0x7FFF
        env.lossless = True
        await env.bring_up(qpns=QPNS[:ports], port_regs=port_regs, global_regs=global_regs,
                           queue_regs=queue_regs, floor=0)

        # a strict-priority filler holds the host output stage, so the other queues fill
        env.host.pause = True
        env.credit_hold = True
        env.queue_frame(packets.udp_sized(9000, seed=5), 0)
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)
        records = []
        for port in range(ports):
            for kind, frame in port_frames(rng, port, QPNS[port]):
                records.append((kind, port, env.queue_frame(frame, port, label=f"{kind} port {port}")))
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)

        for port in range(ports):
            if not env.model.queues[8 * port + LOSSLESS_PRIO].xoff:
                env.error(f"port {port}: the model does not reach XOFF on the lossless priority")
            stats = env.model.port_stats[port]
            if not stats["ECN_MARK"]:
                env.error(f"port {port}: the model marks no frame")
            if stats["DROP_ICRC"] != 1:
                env.error(f"port {port}: the model drops {stats['DROP_ICRC']} frames for ICRC, 1 sent")
        for kind, port, record in records:
            if record.outcome is None:
                env.error(f"{kind} frame of port {port} never reached the model")
            elif kind != "bad_icrc" and not record.outcome.forwarded:
                env.error(f"{kind} frame of port {port} is dropped by the model ({record.outcome})")

        # release the host; XON follows the drain
        env.host.pause = False
        env.credit_hold = False
        await env.drain()
        await ClockCycles(dut.clk, 500)
        for port in range(ports):
            frames = env.port_pfc[port]
            kinds = ["xoff" if frame["enables"] & (1 << LOSSLESS_PRIO) and frame["times"][LOSSLESS_PRIO]
                     else "xon" for _, frame in frames]
            env.log.info("port %d: PFC frames %s", port, kinds)
            if not kinds or kinds[0] != "xoff" or kinds[-1] != "xon":
                env.error(f"port {port}: PFC frames {kinds}, XOFF first and XON last expected")
            env.model.port_stats[port]["PFC_XOFF_FRAMES"] += kinds.count("xoff")
            env.model.port_stats[port]["PFC_XON_FRAMES"] += kinds.count("xon")
        env.log.info("model: %s marks, %d CNP requests, %d packets delivered",
                     [env.model.port_stats[port]["ECN_MARK"] for port in range(ports)],
                     len(env.model.cnp_requests), env.received)
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)

    await watchdog(body(), 2000000)
