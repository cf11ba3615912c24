import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpcov import CovEnv
from kpenv import packets, regs, watchdog

QPN = 0x000F31
JUMBO = 9000


async def disable_in_frame(env, frame, after_beats):
    record = await env.send(frame)
    record.aborted = True
    while env.mac_record is not record:
        await RisingEdge(env.dut.clk)
    await ClockCycles(env.dut.clk, after_beats)
    await env.write(regs.CTRL, env.model.regs[regs.CTRL] & ~env.port_bit)
    env.port_up = False
    if env.mac_record is not record:
        env.error("the port was disabled after the frame's last beat")
    await env.wait_mac()
    await ClockCycles(env.dut.clk, 300)
    await env.enable()
    return record


@cocotb.test()
async def port_disabled_after_admission(dut):
    """A port disabled inside admitted frames ends them with no counter and gives back their cells and charges."""
    env = CovEnv(dut, seed=841)
    env.spread()

    async def body():
        await env.bring_up(qpns=(QPN,))
        await env.send(packets.roce_sized(QPN, 1000, psn=1))
        await env.wait_pending(0)

        # the two frames on two ports, each disabled alone
        for turn, frame, after_beats in ((0, packets.roce_sized(QPN, JUMBO, psn=2), 40),
                                         (1, packets.udp_sized(JUMBO, seed=3), 60)):
            env.use_port(turn)
            admits = env.port_stats["ADMIT"]
            await disable_in_frame(env, frame, after_beats)
            if env.port_stats["ADMIT"] != admits + 1:
                env.error(f"the model does not admit the frame cut on port {env.port}")
        await env.check_counters()
        await env.check_idle_state(qpns=(QPN,))
        for psn in range(3, 8):
            await env.send(packets.roce_sized(QPN, 500 * psn, psn=psn), port=psn % env.num_ports)
        await env.send(packets.udp_sized(300, seed=9))
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)


@cocotb.test()
async def lossless_verdicts_and_outcomes(dut):
    """Every failed check, an unknown QP, floor and shared admissions under each ALPHA sign, on lossless queues."""
    env = CovEnv(dut, seed=842)
    env.spread()
    unknown = QPN + 1
    # priority: (ALPHA field, FLOOR)
    queues = {0: (0x0, 0), 1: (0xE, 0), 2: (0x2, 0), 3: (0x0, 60)}

    def tagged(prio, length, psn, **options):
        return packets.roce_sized(QPN, length, psn=psn, tags=((packets.TPID_CTAG, prio, 7),), **options)

    async def body():
        queue_regs = {}
        for prio, (alpha, floor) in queues.items():
            queue_regs[(prio, regs.Q_ALPHA)] = alpha
            queue_regs[(prio, regs.Q_FLOOR)] = floor
        await env.bring_up(qpns=(QPN,), queue_regs=queue_regs,
                           port_regs={regs.P_CFG: (0xFF << 8) | (3 << 1), regs.P_MAX_FRAME: 4000})
        psn = 0
        for prio in queues:
            for length in (200, 1500):
                await env.send(tagged(prio, length, psn))
                psn += 1
        cases = [
            lambda prio: env.send(tagged(prio, 700, 1), fcs_error=True),
            lambda prio: env.send(packets.udp_sized(700), fcs_error=True),
            lambda prio: env.send(tagged(prio, 4500, 2)),
            lambda prio: env.send(packets.raw_l2(5000)),
            lambda prio: env.send(tagged(prio, 2000, 3, bad_icrc=True)),
            lambda prio: env.send(packets.corrupt_ipv4_checksum(tagged(prio, 300, 4), 18)),
            lambda prio: env.send(packets.corrupt_ipv4_checksum(packets.udp_sized(300), 14)),
            lambda prio: env.send(packets.set_ip_length(tagged(prio, 300, 5), 18, 2)),
            lambda prio: env.send(packets.set_ip_length(packets.udp_sized(300), 14, -3)),
            lambda prio: env.send(packets.roce_sized(unknown, 300, psn=6, tags=((packets.TPID_CTAG, prio, 7),))),
        ]
        for turn, prio in ((1, 0), (2, 3)):
            env.use_port(turn)
            for case in cases:
                record = await case(prio)
                await env.send(tagged(prio, 100, psn))
                psn += 1
                await env.wait_mac()
                if record.outcome.forwarded:
                    env.error(f"the model forwards a failing frame: {record.outcome.reason}")
        await env.wait_pending(0)
        env.use_port(3)
        await disable_in_frame(env, tagged(1, 3990, 50), 30)
        for prio in queues:
            await env.send(tagged(prio, 800, psn))
            psn += 1
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 400000)


@cocotb.test()
async def failed_frames_marked_and_notified(dut):
    """Frames that arrive with CE, or are marked, and then fail a check still request a CNP and count their mark."""
    env = CovEnv(dut, seed=843, port=2)
    qpns = tuple(QPN + 0x10 + index for index in range(8))

    async def body():
        await env.bring_up(qpns=qpns, queue_regs={(0, regs.Q_ECN_MIN): 0, (0, regs.Q_ECN_MAX): 0},
                           port_regs={regs.P_CFG: 7 << 1}, global_regs={regs.STRICT_MASK: 1 << 7})
        env.host.pause = True
        env.credit_hold = True
        await env.send(packets.udp_sized(9000, seed=1))
        await env.send(packets.roce_sized(qpns[0], 1000, psn=1))
        await env.wait_mac()
        cases = (
            (qpns[1], 3, dict(bad_icrc=True), False),
            (qpns[2], 3, {}, True),
            (qpns[3], 1, dict(bad_icrc=True), False),
            (qpns[4], 2, {}, True),
            (qpns[5], 3, dict(ipv=6, bad_icrc=True), False),
        )
        records = []
        for qpn, ecn, options, fcs_error in cases:
            records.append(await env.send(packets.roce_sized(qpn, 600, psn=2, ecn=ecn, **options), fcs_error=fcs_error))
        await env.send(packets.set_ip_length(packets.roce_sized(qpns[6], 600, psn=3, ecn=1), 14, 2))
        await env.wait_mac()
        requests = [record.outcome.cnp for record in records]
        marks = [record.outcome.meta.mark for record in records]
        env.log.info("model CNP requests %s, marks %s", requests, marks)
        if not all(requests) or marks != [False, False, True, True, False]:
            env.error(f"the model's CNP requests {requests} and marks {marks} for the failing frames")
        await env.finish(qpns=qpns)

    await watchdog(body(), 300000)


@cocotb.test()
async def first_failing_check_counts(dut):
    """A frame failing several checks is counted once, for the first failing check in the table's order."""
    env = CovEnv(dut, seed=844, port=3)
    env.spread()

    async def body():
        await env.bring_up(qpns=(QPN,), port_regs={regs.P_MAX_FRAME: 2000})
        good = packets.roce_sized(QPN, 600, psn=1)
        both = packets.corrupt_ipv4_checksum(packets.set_ip_length(packets.roce_sized(QPN, 600, psn=2, bad_icrc=True), 14, 4), 14)
        cases = [
            (packets.roce_sized(QPN, 2500, psn=3, bad_icrc=True), True, "oversize"),
            (packets.roce_sized(QPN, 2500, psn=4), True, "oversize"),
            (packets.set_ip_length(packets.roce_sized(QPN, 600, psn=5, bad_icrc=True), 14, 4), True, "fcs"),
            (both, False, "length"),
            (packets.corrupt_ipv4_checksum(packets.roce_sized(QPN, 600, psn=6, bad_icrc=True), 14), False, "ipcsum"),
            (bytes(packets.udp_sized(60))[:50] + bytes(4), True, "runt"),
        ]
        for frame, fcs_error, reason in cases:
            env.use_port(env.port + 1)
            record = await env.send(frame, fcs_error=fcs_error)
            await env.send(good)
            await env.wait_mac()
            if record.outcome.reason != reason:
                env.error(f"the model gives {record.outcome.reason} for a frame whose first failure is {reason}")
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)
