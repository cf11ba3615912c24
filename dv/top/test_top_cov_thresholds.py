import cocotb
from cocotb.triggers import ClockCycles

from kpcov import CovEnv, block_output, pfc_kinds, release_output
from kpenv import packets, regs, watchdog

QPN = 0x000F61
FILLER_PRIO = 7


def tagged(length, psn, prio, ecn=0):
    return packets.roce_sized(QPN, length, psn=psn, ecn=ecn, tags=((packets.TPID_CTAG, prio, 4),))


@cocotb.test()
async def xoff_at_its_threshold(dut):
    """Occupancy equal to FLOOR + XOFF stays out of XOFF; one cell more enters it."""
    env = CovEnv(dut, seed=881)
    cocotb.start_soon(env.watch_pfc())
    prio = 2
    floor, xoff = 10, 12

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(prio, regs.Q_FLOOR): floor, (prio, regs.Q_XOFF): xoff,
                                       (prio, regs.Q_XON): 4, (FILLER_PRIO, regs.Q_FLOOR): 400},
                           port_regs={regs.P_CFG: (1 << (8 + prio)) | (FILLER_PRIO << 1), regs.P_HEADROOM: 200},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        await block_output(env)

        # five frames of 4 cells and one of 2 reach FLOOR + XOFF exactly
        for psn, length in enumerate((200, 200, 200, 200, 200, 64, 64)):
            await env.send(tagged(length, psn, prio))
            await env.wait_mac()
            await ClockCycles(dut.clk, 100)
            queue = env.model.queues[env.qid(prio)]
            expected = 1 if queue.xoff else 0
            if len(env.pfc_frames) != expected:
                env.error(f"occupancy {queue.occupancy} against {floor + xoff}: {len(env.pfc_frames)} PFC frames, "
                          f"{expected} expected")
        queue = env.model.queues[env.qid(prio)]
        if not queue.xoff or queue.occupancy != floor + xoff + 2:
            env.error(f"the model ends at {queue}")
        await release_output(env)
        await ClockCycles(dut.clk, 300)
        kinds = pfc_kinds(env.pfc_frames)
        if kinds != ["xoff", "xon"]:
            env.error(f"PFC frames {kinds}")
        env.count_pfc(kinds)
        await env.finish(qpns=(QPN,), expect_pfc=True)

    await watchdog(body(), 300000)


@cocotb.test()
async def ecn_judgements_at_their_bounds(dut):
    """Queue depths below, at and above ECN_MIN and ECN_MAX, then QP occupancies across the QP slope."""
    env = CovEnv(dut, seed=882, port=1)
    prio = 0

    async def body():
        await env.bring_up(qpns=(QPN,), shared_pool=3000,
                           queue_regs={(prio, regs.Q_ECN_MIN): 8, (prio, regs.Q_ECN_MAX): 8,
                                       (FILLER_PRIO, regs.Q_FLOOR): 400},
                           port_regs={regs.P_CFG: FILLER_PRIO << 1},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        env.keep_delivered = True
        await block_output(env)
        records = []
        for psn in range(8):
            records.append(await env.send(tagged(64, psn, prio, ecn=1 + psn % 2)))
        await env.wait_mac()
        marks = [record.outcome.meta.mark for record in records]
        if marks != [False] * 5 + [True] * 3:
            env.error(f"the model marks {marks} at depths 0 to 14 against 8")
        await release_output(env)

        # the QP judgement alone, across its slope
        env.credit_hold = True
        for offset, value in ((regs.Q_ECN_MIN, 0x7FFF), (regs.Q_ECN_MAX, 0x7FFF)):
            await env.write(env.queue_reg(prio, offset), value)
        await env.write(regs.QP_ECN_MIN, 6)
        await env.write(regs.QP_ECN_MAX, 30)
        await env.write(regs.QP_ECN_SLOPE, 0x1800)
        await env.write(regs.COMMIT, 1)
        records = []
        for psn in range(20):
            records.append(await env.send(tagged(64, 100 + psn, prio, ecn=1)))
        await env.wait_mac()
        marks = [int(record.outcome.meta.mark) for record in records]
        env.log.info("QP judgement marks at occupancies 0 to 38: %s", marks)
        if marks[:3] != [0, 0, 0] or marks[-4:] != [1, 1, 1, 1] or 1 not in marks[3:16] or 0 not in marks[3:16]:
            env.error(f"the model's QP marks {marks} do not span the slope")
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)


@cocotb.test()
async def lfsr_steps_only_on_admitted_ect(dut):
    """ECT frames dropped for an unknown QP, the QP limit or the pool do not step the port's LFSR; admitted ones do."""
    env = CovEnv(dut, seed=883, port=2)
    limited, unknown = QPN + 1, QPN + 2
    pool_prio = 4

    async def body():
        # with a pool of 250 cells, ALPHA -8 leaves priority 4 a threshold of 0
        await env.bring_up(qpns=(QPN,), shared_pool=250,
                           queue_regs={(0, regs.Q_ECN_MIN): 0, (0, regs.Q_ECN_SLOPE): 250,
                                       (pool_prio, regs.Q_ALPHA): 0x8, (FILLER_PRIO, regs.Q_FLOOR): 400},
                           port_regs={regs.P_CFG: FILLER_PRIO << 1},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        await env.qp_install(limited, limit=1)
        await block_output(env)
        records = []
        for index in range(40):
            ecn = 1 + index % 2
            records.append(await env.send(packets.roce_sized(QPN, 64, psn=index, ecn=ecn)))
            await env.send(packets.roce_sized(unknown, 64, psn=index, ecn=ecn))
            await env.send(packets.roce_sized(limited, 64, psn=index, ecn=ecn))
            await env.send(tagged(64, index, pool_prio, ecn=ecn))
            await env.send(packets.roce_sized(QPN, 64, psn=100 + index))
            if index % 8 == 7:
                await env.send(packets.roce_sized(QPN, 64, psn=200 + index, ecn=ecn, bad_icrc=True))
        await env.wait_mac()
        marks = [int(record.outcome.meta.mark) for record in records]
        stats = env.port_stats
        drops = (stats["DROP_UNKNOWN_QP"], env.model.drop_stats[env.qid(0)]["QPLIMIT"],
                 env.model.drop_stats[env.qid(pool_prio)]["POOL"])
        env.log.info("model marks %s, drops %s", "".join(map(str, marks)), drops)
        if drops != (40, 40, 40) or not 5 < sum(marks) < 35:
            env.error(f"the model's drops {drops} and marks {marks} do not test the LFSR")
        await release_output(env)
        await env.finish(qpns=(QPN, limited))

    await watchdog(body(), 400000)


def ipv4_header_valid(frame, l3off):
    header = frame[l3off:l3off + (frame[l3off] & 0xF) * 4]
    total = sum((header[i] << 8) | header[i + 1] for i in range(0, len(header), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


@cocotb.test()
async def ce_rewrite_under_tags_and_options(dut):
    """Marked frames with zero to two tags, IPv4 options and IPv6 are delivered with CE and a valid IPv4 checksum."""
    env = CovEnv(dut, seed=884, port=3)

    async def body():
        await env.bring_up(qpns=(QPN,), queue_regs={(0, regs.Q_ECN_MIN): 0, (0, regs.Q_ECN_MAX): 0},
                           port_regs={regs.P_CFG: FILLER_PRIO << 1},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO, regs.CNP_INTERVAL: 0})
        env.keep_delivered = True
        await block_output(env)
        await env.send(packets.roce_sized(QPN, 300, psn=0))
        tag_sets = ((), ((packets.TPID_CTAG, 0, 5),), ((packets.TPID_STAG, 0, 5), (packets.TPID_CTAG, 0, 6)))
        psn = 1
        for tags in tag_sets:
            for ipv, words in ((4, 0), (4, 1), (4, 10), (6, 0)):
                for ecn in (1, 2):
                    await env.send(packets.roce_sized(QPN, 200 + psn, psn=psn, ipv=ipv, tags=tags, ecn=ecn,
                                                      options_words=words))
                    psn += 1
        await env.wait_mac()
        await release_output(env)
        marked = 0
        for meta, data in env.delivered:
            if not meta.mark:
                continue
            marked += 1
            l3off = 14 + 4 * ((data[12:14] in (b"\x81\x00", b"\x88\xa8")) + (data[16:18] in (b"\x81\x00", b"\x88\xa8")))
            if data[l3off] >> 4 == 4:
                if data[l3off + 1] & 3 != 3 or not ipv4_header_valid(data, l3off):
                    env.error(f"marked IPv4 packet {meta.psn}: TOS 0x{data[l3off + 1]:02x}, checksum not valid")
            elif (data[l3off + 1] >> 4) & 3 != 3:
                env.error(f"marked IPv6 packet {meta.psn}: traffic class not CE")
        if marked != 24:
            env.error(f"{marked} marked packets, 24 expected")
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)


@cocotb.test()
async def qp_judgement_only_for_known_qps(dut):
    """With the QP thresholds at zero, ECT RoCEv2 frames of a known QP are marked and ECT frames of other kinds are not."""
    env = CovEnv(dut, seed=885, port=0)

    async def body():
        await env.bring_up(qpns=(QPN,), global_regs={regs.QP_ECN_MIN: 0, regs.QP_ECN_MAX: 0})
        env.keep_delivered = True
        env.credit_hold = True
        for psn in range(6):
            ecn = 1 + psn % 2
            await env.send(packets.roce_sized(QPN, 200, psn=psn, ecn=ecn))
            await env.send(packets.udp_sized(200, ecn=ecn, seed=psn))
            await env.send(packets.udp_sized(200, ipv=6, ecn=ecn, seed=psn))
            await env.send(packets.roce_sized(QPN, 200, psn=50 + psn, ecn=3))
        await env.wait_pending(0)
        marks = [(meta.roce, meta.mark) for meta, _ in env.delivered]
        roce = [mark for is_roce, mark in marks if is_roce]
        other = [mark for is_roce, mark in marks if not is_roce]
        if any(other) or sum(roce) != 5:
            env.error(f"the model marks RoCEv2 {roce} and other frames {other}")
        await env.finish(qpns=(QPN,))

    await watchdog(body(), 300000)
