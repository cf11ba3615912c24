import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpcov import CovEnv
from kpenv import packets, regs, watchdog
from kpmodel.model import CNP_FIFO_DEPTH

JUMBO = 9000
# from a frame's first beat until its admission is surely past, on either build
ADMITTED_CYCLES = 60


async def first_beat(env, record):
    while env.mac_record is not record:
        await RisingEdge(env.dut.clk)


@cocotb.test()
async def rollback_after_qp_removed(dut):
    """A jumbo frame fails its ICRC after its QP was removed, given a new tag, or emptied by a return, during the frame."""
    env = CovEnv(dut, seed=811)
    removed_qp, retagged_qp = 0x000D01, 0x000D02
    successor = retagged_qp + 0x001000

    async def body():
        await env.bring_up(qpns=(removed_qp, retagged_qp))
        await env.send(packets.roce_sized(removed_qp, 300, psn=1))
        await env.wait_pending(0)

        # removed while its cells arrive: the rollback finds no QP and the charge stays
        record = await env.send(packets.roce_sized(removed_qp, JUMBO, psn=2, bad_icrc=True))
        generation = env.model.qps[removed_qp & 0xFFF].gen
        await first_beat(env, record)
        await ClockCycles(dut.clk, ADMITTED_CYCLES)
        await env.qp_remove(removed_qp)
        if env.mac_record is not record:
            env.error("the QP removal finished after the frame's last beat")
        await env.wait_mac()
        await ClockCycles(dut.clk, 400)
        cells = record.outcome.meta.cells
        model = env.model
        model.global_stats["UNCH_GEN_MISMATCH"] += 1
        model.qps[removed_qp & 0xFFF].occ = cells
        entry = await env.qp_read(removed_qp & 0xFFF)
        if entry.valid or entry.gen != generation or entry.occ != cells:
            env.error(f"removed QP reads {entry}, occupancy {cells} and generation {generation} expected")
        await env.check_counters()

        # installed again with a new generation and no occupancy
        await env.qp_install(removed_qp)
        await env.send(packets.roce_sized(removed_qp, 300, psn=3))

        # a new tag on the same entry: the rollback of the old QP must not touch it
        record = await env.send(packets.roce_sized(retagged_qp, JUMBO, psn=4, bad_icrc=True))
        await first_beat(env, record)
        await ClockCycles(dut.clk, ADMITTED_CYCLES)
        await env.qp_install(successor)
        if env.mac_record is not record:
            env.error("the new tag was written after the frame's last beat")
        await env.wait_mac()
        await ClockCycles(dut.clk, 400)
        model.global_stats["UNCH_GEN_MISMATCH"] += 1
        await env.send(packets.roce_sized(successor, 300, psn=5))
        await env.send(packets.roce_sized(retagged_qp, 300, psn=6))

        # a return above the charge empties the QP, so the rollback after it clamps at zero
        await env.drain()
        record = await env.send(packets.roce_sized(successor, JUMBO, psn=7, bad_icrc=True))
        await first_beat(env, record)
        await ClockCycles(dut.clk, ADMITTED_CYCLES)
        await env.send_credit(successor, model.qps[successor & 0xFFF].gen, record.outcome.meta.cells + 5)
        if env.mac_record is not record:
            env.error("the credit return was taken after the frame's last beat")
        await env.wait_mac()
        await ClockCycles(dut.clk, 400)
        if model.global_stats["CR_UNDERFLOW"] != 1:
            env.error("the model does not clamp the return")
        model.int_status = 0
        await env.write(regs.INT_STATUS, 0x3F)
        await env.finish(qpns=(removed_qp, successor))
        if env.port_stats["DROP_ICRC"] != 3 or env.port_stats["DROP_UNKNOWN_QP"] != 1:
            env.error("the model does not see the three ICRC failures and the unknown QP")
        env.check()

    await watchdog(body(), 400000)


@cocotb.test()
async def cnp_fifo_full(dut):
    """CNP requests while cnp_tready is low fill the FIFO; the rest are dropped and leave their QP entries as they were."""
    env = CovEnv(dut, seed=812, port=1)
    qpns = tuple(0x000E00 + index for index in range(2 * CNP_FIFO_DEPTH))

    async def body():
        await env.bring_up(qpns=qpns)
        env.cnp_ready_busy = 1.0
        await ClockCycles(dut.clk, 4)
        for psn, qpn in enumerate(qpns):
            await env.send(packets.roce_sized(qpn, 200, psn=psn, ecn=3))
        await env.wait_mac()
        await ClockCycles(dut.clk, 200)

        # the model has no FIFO, so the requests past its depth become drops here
        model = env.model
        stats = env.port_stats
        dropped = model.cnp_requests[CNP_FIFO_DEPTH:]
        del model.cnp_requests[CNP_FIFO_DEPTH:]
        for qpn, _ in dropped:
            stats["CNP_REQ"] -= 1
            stats["CNP_DROP"] += 1
            entry = model.qps[qpn & 0xFFF]
            entry.cnp_recent = False
            entry.cnp_time = 0
        await env.check_counters()
        for qpn in qpns:
            entry = await env.qp_read(qpn & 0xFFF)
            recent = qpn not in [drop for drop, _ in dropped]
            if entry.cnp_recent != recent:
                env.error(f"QP 0x{qpn:06x}: CNP_RECENT {entry.cnp_recent}, expected {recent}")
        if env.cnp_seen:
            env.error(f"{len(env.cnp_seen)} CNP requests taken while cnp_tready was low")

        # within the interval only the QPs whose request was dropped ask again
        env.cnp_ready_busy = 0.0
        await ClockCycles(dut.clk, 50)
        for psn, qpn in enumerate(qpns):
            await env.send(packets.roce_sized(qpn, 200, psn=100 + psn, ecn=3))
        await env.wait_mac()
        if [qpn for qpn, _ in model.cnp_requests[CNP_FIFO_DEPTH:]] != [qpn for qpn, _ in dropped]:
            env.error(f"the model asks again for {model.cnp_requests[CNP_FIFO_DEPTH:]}")
        await env.finish(qpns=qpns)

    await watchdog(body(), 400000)


@cocotb.test()
async def credit_return_during_clear(dut):
    """Credit returns accepted during the QP memory clear find cleared entries and count as unknown."""
    env = CovEnv(dut, seed=813, port=2)
    qpn = 0x000A10

    async def body():
        await env.reset()
        await env.send_credit(qpn, 0, 3)
        await env.send_credit(qpn + 1, 1, 0)
        status = await env.read(regs.STATUS)
        if status & regs.STATUS_QP_INIT_DONE:
            env.error("QP_INIT_DONE already set, the returns did not meet the clear")
        await env.wait_init()
        await env.configure()
        await env.qp_install(qpn)
        await env.qp_install(qpn + 1)
        await env.enable()
        for psn in range(4):
            await env.send(packets.roce_sized(qpn + psn % 2, 500, psn=psn))
        if env.model.global_stats["CR_UNKNOWN_QP"] != 2:
            env.error("the model does not count the two returns as unknown")
        await env.finish(qpns=(qpn, qpn + 1))

        # removal of an empty QP keeps its generation
        await env.qp_remove(qpn + 1)
        await env.check_qps((qpn + 1,))
        env.check()

    await watchdog(body(), 200000)


@cocotb.test()
async def generation_wraps(dut):
    """Eighteen removals and installs, and a new tag, step the 4-bit generation through its wrap."""
    env = CovEnv(dut, seed=814, port=3)
    qpn = 0x000A31

    async def body():
        await env.bring_up(qpns=(qpn,))
        for round_index in range(18):
            await env.qp_remove(qpn)
            await env.qp_install(qpn)
            if round_index % 6 == 5:
                await env.check_qps((qpn,))
                await env.send(packets.roce_sized(qpn, 300, psn=round_index))
                await env.wait_pending(0)
        retagged = qpn + 0x005000
        await env.qp_install(retagged)
        await env.check_qps((retagged,))
        await env.send(packets.roce_sized(retagged, 300, psn=50))
        await env.send(packets.roce_sized(qpn, 300, psn=51))
        await env.finish(qpns=(retagged,))

    await watchdog(body(), 300000)


@cocotb.test()
async def override_changed_during_frame(dut):
    """A priority override written after a frame's admission leaves that frame on the priority it was admitted with."""
    env = CovEnv(dut, seed=815, port=0)
    qpn = 0x000A41

    async def body():
        await env.bring_up(qpns=(qpn,))
        await env.qp_install(qpn, ovr_en=True, ovr_prio=2)
        record = await env.send(packets.roce_sized(qpn, JUMBO, psn=1))
        await first_beat(env, record)
        await ClockCycles(dut.clk, ADMITTED_CYCLES)
        await env.qp_install(qpn, ovr_en=True, ovr_prio=6)
        if env.mac_record is not record:
            env.error("the override was written after the frame's last beat")
        await env.send(packets.roce_sized(qpn, 300, psn=2))
        await env.qp_install(qpn)
        await env.send(packets.roce_sized(qpn, 300, psn=3))
        await env.wait_mac()
        if record.outcome.meta.qprio != 2:
            env.error(f"the model schedules the frame on {record.outcome.meta.qprio}")
        await env.finish(qpns=(qpn,))

    await watchdog(body(), 300000)
