import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv, random_frame
from kpenv import packets, random_pause, regs, watchdog

QPNS = (0x000701, 0x010702, 0x000703, 0x3AB704)
SHARED_QP = 0x3AB7F0
CTAG = (packets.TPID_CTAG, 0, 12)


async def snapshot(env, qpns):
    # the cells of four failed jumbo frames go back to the free lists one a cycle
    await ClockCycles(env.dut.clk, 1000)
    used = await env.read(regs.BUF_USED)
    charged = await env.read(regs.CHARGED)
    occ = tuple([(await env.qp_read(qpn & 0xFFF)).occ for qpn in qpns])
    return used, charged, occ


@cocotb.test()
async def kp4_jumbo_icrc_rollback(dut):
    """Jumbo frames failing their ICRC or FCS on all four ports at once give back every cell and charge."""
    env = PortsEnv(dut, seed=521)
    rng = random.Random(521)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.pause = True
        env.credit_hold = True
        for psn in range(3):
            for port in range(4):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(200, 3000), psn=psn), port)
        await env.wait_idle()
        before = await snapshot(env, QPNS)
        model_occ = tuple(env.model.qps[qpn & 0xFFF].occ for qpn in QPNS)
        if before[2] != model_occ:
            env.error(f"QP occupancy {before[2]} before the jumbo frames, model {model_occ}")

        bad = [
            ("icrc", lambda port: (packets.roce_sized(QPNS[port], 9212, psn=50, bad_icrc=True), False)),
            ("icrc_tagged_v6", lambda port: (packets.roce_sized(QPNS[(port + 1) % 4], 9000, psn=51, ipv=6,
                                                                tags=(CTAG,), bad_icrc=True), False)),
            ("fcs", lambda port: (packets.roce_sized(QPNS[port], 9212, psn=52), True)),
        ]
        for name, make in bad:
            records = []
            for port in range(4):
                frame, fcs_error = make(port)
                records.append(env.queue_frame(frame, port, fcs_error=fcs_error, label=name))
            # cells are in the buffer long before the last beat
            await ClockCycles(dut.clk, 400)
            during = await env.read(regs.BUF_USED)
            if during <= before[0] + 4 * 20:
                env.error(f"{name}: BUF_USED {during} in the middle of the frames, {before[0]} before them")
            await env.wait_idle()
            after = await snapshot(env, QPNS)
            env.log.info("%s: BUF_USED, CHARGED, QP occupancy before %s, after %s", name, before, after)
            if after != before:
                env.error(f"{name}: BUF_USED, CHARGED, QP occupancy {after} after the failed frames, "
                          f"{before} before")
            if any(record.outcome.forwarded for record in records):
                env.error(f"{name}: the model forwards a failed frame")
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 1500000)


@cocotb.test()
async def kp4_failed_charge_released_at_verdict(dut):
    """A failed jumbo frame's whole charge leaves CHARGED at its verdict, before its cells are free."""
    env = PortsEnv(dut, seed=524)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.pause = True
        env.credit_hold = True
        for port in range(4):
            env.queue_frame(packets.roce_sized(QPNS[port], 1000, psn=1), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 300)
        used = await env.read(regs.BUF_USED)
        charged = await env.read(regs.CHARGED)

        record = env.queue_frame(packets.roce_sized(QPNS[1], 9212, psn=60, bad_icrc=True), 1)
        while record.end_cycle is None:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 40)
        charged_after = await env.read(regs.CHARGED)
        used_after = await env.read(regs.BUF_USED)
        env.log.info("BUF_USED %d and CHARGED %d before, %d and %d at %d cycles after the last beat", used,
                     charged, used_after, charged_after, env.cycle - record.end_cycle)
        if charged_after != charged:
            env.error(f"CHARGED {charged_after} {env.cycle - record.end_cycle} cycles after the failed frame's "
                      f"last beat, {charged} before it")
        if used_after <= used:
            env.error(f"BUF_USED {used_after} already back to {used}: the cells cannot all be free yet")
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 500000)


@cocotb.test()
async def kp4_qp_reinstalled_with_old_credits(dut):
    """A QP that all four ports feed is removed with packets buffered and installed again."""
    env = PortsEnv(dut, seed=522)
    rng = random.Random(522)
    qpn = SHARED_QP

    async def body():
        await env.bring_up(qpns=QPNS + (qpn,))
        env.host.pause = True
        env.credit_hold = True
        for psn in range(4):
            for port in range(4):
                env.queue_frame(packets.roce_sized(qpn, rng.randint(60, 2500), psn=psn), port)
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 500), psn=psn), port)
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)

        await env.qp_remove(qpn)
        removed = await env.qp_read(qpn & 0xFFF)
        if removed.valid or removed.gen != 1:
            env.error(f"removed entry reads {removed}")
        unknown = [env.queue_frame(packets.roce_sized(qpn, 300, psn=100 + port), port) for port in range(4)]
        await env.wait_idle()
        if any(record.outcome.admitted for record in unknown):
            env.error("the model admits a frame of a removed QP")
        await env.qp_install(qpn)
        fresh = await env.qp_read(qpn & 0xFFF)
        if fresh.occ != 0 or fresh.gen != 2:
            env.error(f"reinstalled entry reads {fresh}")
        for psn in range(200, 203):
            for port in range(4):
                env.queue_frame(packets.roce_sized(qpn, rng.randint(60, 2500), psn=psn), port)
        await env.wait_idle()

        env.host.set_pause_generator(random_pause(rng, 0.3))
        env.host.pause = False
        while env.pending():
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 100)
        old = [item for item in env.credit_queue if item[0] == qpn and item[1] == 1]
        new = [item for item in env.credit_queue if item not in old]
        env.credit_queue.clear()
        if len(old) != 16:
            env.error(f"{len(old)} packets of the old generation delivered, 16 sent")
        for item in old:
            await env.send_credit(*item)
        await ClockCycles(dut.clk, 50)
        await env.check_qps([qpn])
        stale = await env.read64(regs.global_stat("CR_GEN_MISMATCH"))
        if stale != 16:
            env.error(f"CR_GEN_MISMATCH {stale} after the old credits, 16 expected")
        env.credit_queue.extend(new)
        env.credit_hold = False
        await env.finish_ports(qpns=QPNS + (qpn,))

    await watchdog(body(), 1500000)


@cocotb.test()
async def kp4_credit_returns_total_charge(dut):
    """Credit returns of merged and single packets, totalling the charged cells, empty every QP."""
    env = PortsEnv(dut, seed=523)
    rng = random.Random(523)

    async def body():
        await env.bring_up(qpns=QPNS)
        env.host.set_pause_generator(random_pause(rng, 0.3))
        env.credit_hold = True
        charged = dict.fromkeys(QPNS, 0)
        psn = 0
        for _round in range(4):
            for size in (1024, 2048, 4096):
                for port in range(4):
                    qpn = rng.choice(QPNS)
                    env.queue_frame(packets.roce(qpn, psn=psn, tags=(CTAG,),
                                                 payload=bytes(rng.getrandbits(8) for _ in range(size))), port)
                    env.queue_frame(packets.roce(qpn, psn=psn + 1, tags=(CTAG,), payload=bytes(size - 24)), port)
                    env.queue_frame(random_frame(rng, QPNS, psn), port)
                    psn += 2
            await env.wait_sent(limit=8)
        await env.wait_idle()
        while env.pending():
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 100)

        # returns merged per QP and generation, in random groups
        items = list(env.credit_queue)
        env.credit_queue.clear()
        for qpn, _gen, cells in items:
            charged[qpn] += cells
        for qpn in QPNS:
            entry = await env.qp_read(qpn & 0xFFF)
            if entry.occ != charged[qpn]:
                env.error(f"QP 0x{qpn:06x} occupancy {entry.occ} with the host holding {charged[qpn]} cells")
        rng.shuffle(items)
        while items:
            qpn, gen, cells = items.pop()
            for other in [item for item in items if item[:2] == (qpn, gen)][:rng.randint(0, 3)]:
                items.remove(other)
                cells += other[2]
            await env.send_credit(qpn, gen, cells)
        await ClockCycles(dut.clk, 50)
        for qpn in QPNS:
            entry = await env.qp_read(qpn & 0xFFF)
            if entry.occ:
                env.error(f"QP 0x{qpn:06x} occupancy {entry.occ} after every charged cell came back")
        if env.model.global_stats["CR_UNDERFLOW"]:
            env.error("the model clamps a return")
        env.credit_hold = False
        await env.finish_ports(qpns=QPNS)

    await watchdog(body(), 2000000)


@cocotb.test()
async def kp4_credit_return_under_header_load(dut):
    """cr_tvalid held high while minimum frames of one QP arrive on all ports: a return is taken every 64 cycles."""
    env = PortsEnv(dut, seed=525)
    qpn = SHARED_QP

    async def body():
        await env.bring_up(qpns=(qpn,))
        env.credit_hold = True
        for index in range(800):
            for port in range(4):
                env.queue_frame(packets.roce_sized(qpn, 60, psn=index), port)
        while env.model.qps[qpn & 0xFFF].occ < 400:
            await RisingEdge(dut.clk)

        # one-cell returns back to back, with the valid never dropped
        gaps = []
        returned = 0
        last = env.cycle
        dut.cr_tdata.value = (1 << 32) | (1 << 24) | qpn
        dut.cr_tvalid.value = 1
        def arriving():
            return env.driver.busy() or any(queue.frames for queue in env.queues)

        while arriving() and returned < 600:
            await RisingEdge(dut.clk)
            if int(dut.cr_tready.value):
                env.model.credit_return(qpn, 1, 1)
                returned += 1
                gaps.append(env.cycle - last)
                last = env.cycle
        dut.cr_tvalid.value = 0
        busy = arriving()
        env.log.info("%d returns under load, longest wait %d cycles, headers still arriving: %s", returned,
                     max(gaps), busy)
        if not busy:
            env.error("the frames ended before the returns did")
        if max(gaps) > 64:
            env.error(f"a credit return waited {max(gaps)} cycles with cr_tvalid high")
        env.credit_hold = False
        await env.finish_ports(qpns=(qpn,))

    await watchdog(body(), 1000000)
