import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kpcov import CovEnv, block_output
from kpenv import packets, regs, watchdog

QPN = 0x000F41
LOSSLESS_PRIO = 1


async def wait_for(env, signal, limit=2000, bit=None):
    """Waits for the case's port's bit of a per-port signal, or for the given bit."""
    bit = env.port_bit if bit is None else bit
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if int(signal.value) & bit:
            return True
    env.error(f"{signal._name} never rose")
    return False


async def reset_and_recover(env, release=(), turn=None):
    """Reset now, drop the inputs the test held across it, and check the block comes back empty, with its
    traffic on the port of the given turn from then on."""
    dut = env.dut

    async def drop_inputs():
        await ClockCycles(dut.clk, 2)
        for signal in release:
            signal.value = 0

    cocotb.start_soon(drop_inputs())
    await env.reset()
    if turn is not None:
        env.use_port(turn)
    if hasattr(env.pfc, "pause"):
        env.pfc.pause = False
    else:
        dut.pfc_tready.value = (1 << env.num_ports) - 1
    await recover(env)


async def recover(env):
    dut = env.dut
    for name in ("host_tvalid", "cnp_tvalid", "pfc_tvalid", "pfc_req", "irq", "qdeny"):
        if int(getattr(dut, name).value):
            env.error(f"{name} high after reset")
    env.host.pause = False
    env.cnp_ready_busy = 0.0
    await env.wait_init()
    await env.check_counters()
    await env.check_idle_state()
    status = await env.read(regs.INT_STATUS)
    if status:
        env.error(f"INT_STATUS 0x{status:02x} after reset")
    await env.configure()
    await env.qp_install(QPN)
    await env.enable()
    for psn in range(6):
        await env.send(packets.roce_sized(QPN, 200 + 700 * psn, psn=psn, ecn=psn % 2))
    await env.finish(qpns=(QPN,))


@cocotb.test()
async def reset_with_outputs_pending(dut):
    """Reset with packets at the host output, a CNP request waiting, a credit return offered and register accesses open."""
    env = CovEnv(dut, seed=851)

    async def body():
        # packets buffered and the host output valid but stalled
        await env.bring_up(qpns=(QPN,))
        env.host.pause = True
        for psn in range(4):
            await env.send(packets.roce_sized(QPN, 3000, psn=psn))
        await env.wait_mac()
        if await wait_for(env, dut.host_tvalid, bit=1):
            used = await env.read(regs.BUF_USED)
            env.log.info("reset with the host output valid and %d cells buffered", used)
        await reset_and_recover(env, turn=1)

        # a CNP request that cnp_tready does not take
        env.cnp_ready_busy = 1.0
        await env.send(packets.roce_sized(QPN, 300, psn=10, ecn=3))
        await wait_for(env, dut.cnp_tvalid, bit=1)
        await reset_and_recover(env, turn=2)

        # a credit return held valid over the reset edge
        env.credit_hold = True
        dut.cr_tdata.value = (1 << 32) | (1 << 24) | QPN
        dut.cr_tvalid.value = 1
        await ClockCycles(dut.clk, 3)
        await reset_and_recover(env, release=(dut.cr_tvalid,), turn=3)

        # a read address and then a write address with its data offered at the reset edge
        for turn, names in ((0, ("s_axil_arvalid",)), (1, ("s_axil_awvalid", "s_axil_wvalid"))):
            dut.s_axil_araddr.value = regs.STATUS
            dut.s_axil_awaddr.value = regs.STRICT_MASK
            dut.s_axil_wdata.value = 0xFF
            dut.s_axil_wstrb.value = 0xF
            signals = [getattr(dut, name) for name in names]
            for signal in signals:
                signal.value = 1
            await RisingEdge(dut.clk)
            await reset_and_recover(env, release=signals, turn=turn)
            strict = await env.read(regs.STRICT_MASK)
            if strict:
                env.error(f"STRICT_MASK reads 0x{strict:02x} after reset")

    await watchdog(body(), 600000)


@cocotb.test()
async def reset_with_pfc_frame_out(dut):
    """Reset while an XOFF frame is held by pfc_tready low."""
    env = CovEnv(dut, seed=852, port=1)

    async def body():
        await env.bring_up(qpns=(QPN,), queue_regs={(LOSSLESS_PRIO, regs.Q_XOFF): 20},
                           port_regs={regs.P_CFG: (1 << (8 + LOSSLESS_PRIO)) | (7 << 1)},
                           global_regs={regs.STRICT_MASK: 1 << 7})
        # in KP1 the PFC sink drives pfc_tready itself
        if hasattr(env.pfc, "pause"):
            env.pfc.pause = True
        else:
            dut.pfc_tready.value = ((1 << env.num_ports) - 1) & ~env.port_bit
        await block_output(env)
        for psn in range(3):
            await env.send(packets.roce_sized(QPN, 700, psn=psn, tags=((packets.TPID_CTAG, LOSSLESS_PRIO, 3),)))
        await env.wait_mac()
        await wait_for(env, dut.pfc_tvalid)
        await reset_and_recover(env)

    await watchdog(body(), 400000)


@cocotb.test()
async def reset_during_qp_clear(dut):
    """A second reset in the middle of the QP memory clear restarts the clear."""
    env = CovEnv(dut, seed=853, port=2)

    async def body():
        await env.bring_up(qpns=(QPN,))
        await env.send(packets.roce_sized(QPN, 500, psn=1))
        await env.wait_pending(0)
        await env.reset()
        await ClockCycles(dut.clk, 1500)
        status = await env.read(regs.STATUS)
        if status & regs.STATUS_QP_INIT_DONE:
            env.error("QP_INIT_DONE set 1,500 cycles into the clear")
        await env.reset()
        while not (await env.read(regs.STATUS)) & regs.STATUS_QP_INIT_DONE:
            await ClockCycles(dut.clk, 16)
        if env.cycle - env.reset_cycle < 4096:
            env.error(f"the clear after the second reset ended after {env.cycle - env.reset_cycle} cycles")
        await recover(env)
        entry = await env.qp_read(QPN & 0xFFF)
        env.log.info("QP entry after the traffic: %s", entry)

    await watchdog(body(), 400000)
