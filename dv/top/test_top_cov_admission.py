import cocotb
from cocotb.triggers import ClockCycles

from kpcov import CovEnv, block_output, check_interrupt, pfc_kinds, release_output
from kpenv import packets, regs, watchdog
from kpmodel.model import CAP_MARGIN, NUM_CELLS
from kprate import QPNS, HeldCredits, RateEnv

FILLER_PRIO = 7
STORM_FRAMES = 2400

# The buffer is filled to 40 cells below the cap. The stalled host stage may have read up to 16 of them ahead,
# which releases them, so one probe of 32 cells fits either way and a second never does.
CAP = NUM_CELLS - CAP_MARGIN
JUMBO_CELLS = 144
CAP_FILL = CAP - 40
PROBE_LENGTH = 64 * 32 - 4


def tagged(qpn, length, psn, prio, ecn=0):
    return packets.roce_sized(qpn, length, psn=psn, ecn=ecn, tags=((packets.TPID_CTAG, prio, 10),))


def filler_config(lossless=0, **config):
    config.setdefault("port_regs", {})[regs.P_CFG] = (lossless << 8) | (FILLER_PRIO << 1)
    config.setdefault("global_regs", {})[regs.STRICT_MASK] = 1 << FILLER_PRIO
    config.setdefault("queue_regs", {})[(FILLER_PRIO, regs.Q_FLOOR)] = 400
    return config


@cocotb.test()
async def qp_limit_lossy_and_lossless(dut):
    """A lossy QP over its limit is dropped with QPLIMIT; a lossless QP over its limit is admitted and marked."""
    env = CovEnv(dut, seed=801)
    lossy_qp, lossless_qp = 0x000B01, 0x010B02
    limit = 25

    async def body():
        await env.bring_up(**filler_config(lossless=1 << 1))
        await env.qp_install(lossy_qp, limit=limit)
        await env.qp_install(lossless_qp, limit=limit)
        await block_output(env)

        # 11, 11 and 3 cells reach the limit exactly, then 11 and 2 cross it
        lossy = [(700, 0), (700, 1), (150, 0), (700, 1), (64, 0)]
        records = []
        for psn, (length, ecn) in enumerate(lossy):
            records.append(await env.send(tagged(lossy_qp, length, psn, 0, ecn)))
        # the third and fourth cross it, one ECT and one not
        for psn, ecn in enumerate((0, 1, 2, 0)):
            records.append(await env.send(tagged(lossless_qp, 700, psn, 1, ecn)))
        await env.wait_mac()
        await ClockCycles(dut.clk, 200)

        model = env.model
        if model.drop_stats[env.qid(0)]["QPLIMIT"] != 2:
            env.error(f"the model drops {model.drop_stats[env.qid(0)]['QPLIMIT']} lossy frames at the QP limit, "
                      "2 expected")
        if env.port_stats["QP_LIMIT_MARK"] != 2:
            env.error(f"the model counts {env.port_stats['QP_LIMIT_MARK']} QP limit marks, 2 expected")
        forced = [record.outcome.meta.mark for record in records[5:]]
        if forced != [False, False, True, False]:
            env.error(f"the model marks the lossless frames {forced}")
        for name, seen in (("QPLIMIT", await env.read64(regs.drop_stat(env.qid(0), "QPLIMIT"))),
                           ("QP_LIMIT_MARK", await env.read64(regs.port_stat(env.port, "QP_LIMIT_MARK")))):
            env.log.info("%s reads %d with the host stalled", name, seen)
        lossy_entry = await env.qp_read(lossy_qp & 0xFFF)
        if lossy_entry.occ != limit:
            env.error(f"lossy QP occupancy {lossy_entry.occ} at its limit of {limit}")

        # a new limit written over the installed QP keeps its occupancy and generation
        await env.qp_install(lossy_qp, limit=2 * limit)
        entry = await env.qp_read(lossy_qp & 0xFFF)
        if (entry.occ, entry.gen, entry.limit) != (limit, lossy_entry.gen, 2 * limit):
            env.error(f"lossy QP reads {entry} after its limit was raised")
        record = await env.send(tagged(lossy_qp, 700, 5, 0))
        await env.wait_mac()
        if not record.outcome.admitted:
            env.error("the model drops a frame under the raised limit")

        # returned credits and a raised limit let more in; credits wait so that none races an admission
        await release_output(env)
        env.credit_hold = True
        for psn in range(10, 13):
            await env.send(tagged(lossy_qp, 700, psn, 0))
            await env.send(tagged(lossless_qp, 700, psn, 1))
        await env.finish(qpns=(lossy_qp, lossless_qp))

    await watchdog(body(), 400000)


@cocotb.test()
async def pool_under_each_alpha_sign(dut):
    """Lossy queues sharing a small pool with negative, zero and positive ALPHA, and floors with no pool."""
    env = CovEnv(dut, seed=802, port=1)
    # priority: (ALPHA field, FLOOR)
    queues = {0: (0x8, 0), 1: (0xE, 0), 2: (0x0, 0), 3: (0x2, 0), 4: (0x7, 0), 5: (0xF, 30), 6: (0x0, 20)}
    qpns = {prio: 0x000C00 + prio for prio in queues}

    async def body():
        queue_regs = {}
        for prio, (alpha, floor) in queues.items():
            queue_regs[(prio, regs.Q_ALPHA)] = alpha
            queue_regs[(prio, regs.Q_FLOOR)] = floor
        config = filler_config(shared_pool=60)
        config["queue_regs"].update(queue_regs)
        await env.bring_up(qpns=tuple(qpns.values()), **config)
        await block_output(env)

        psn = 0
        for _ in range(6):
            for prio, qpn in qpns.items():
                await env.send(tagged(qpn, 200, psn, prio))
                psn += 1
        await env.wait_mac()
        await ClockCycles(dut.clk, 200)
        model = env.model
        queue_of = {prio: model.queues[env.qid(prio)] for prio in queues}
        drops = {prio: model.drop_stats[env.qid(prio)]["POOL"] for prio in queues}
        for prio, queue in queue_of.items():
            env.log.info("port %d priority %d: floor %d shared %d, %d pool drops", env.port, prio, queue.floor_used,
                         queue.shared_used, drops[prio])
        if drops[0] != 6:
            env.error("the model admits a frame with ALPHA -8")
        for prio in (1, 2, 3):
            if not queue_of[prio].shared_used or not drops[prio]:
                env.error(f"the model has no shared charge or no pool drop on priority {prio}")
        if queue_of[5].floor_used != 24 or queue_of[6].floor_used != 20:
            env.error("the model fills neither floor")
        await env.check_counters()
        await release_output(env)

        # no shared pool: only the floor admits
        await env.write(regs.SHARED_POOL, 0)
        await env.write(regs.COMMIT, 1)
        await block_output(env)
        for _ in range(8):
            for prio in (2, 6):
                await env.send(tagged(qpns[prio], 200, psn, prio))
                psn += 1
        await env.wait_mac()
        await ClockCycles(dut.clk, 200)
        if queue_of[6].floor_used != 20 or queue_of[2].occupancy:
            env.error("with no shared pool the model admits beyond the floor")
        await env.check_counters()
        await release_output(env)
        await env.finish(qpns=tuple(qpns.values()))

    await watchdog(body(), 600000)


@cocotb.test()
async def pool_shrunk_below_its_use(dut):
    """SHARED_POOL committed below the cells already shared leaves no free pool, never a wrapped one."""
    env = CovEnv(dut, seed=803, port=2)
    qpn = 0x000B11

    async def body():
        config = filler_config(shared_pool=200, alpha=3)
        config["queue_regs"][(2, regs.Q_FLOOR)] = 8
        await env.bring_up(qpns=(qpn,), **config)
        await block_output(env)
        for psn in range(10):
            await env.send(tagged(qpn, 700, psn, 0))
        await env.wait_mac()
        await ClockCycles(dut.clk, 100)
        shared = sum(queue.shared_used for queue in env.model.queues)
        await env.write(regs.SHARED_POOL, 50)
        await env.write(regs.COMMIT, 1)

        # the floor still admits, the shared pool nothing
        records = [await env.send(tagged(qpn, 200, 20 + psn, prio)) for psn, prio in enumerate((0, 1, 2, 2, 2))]
        await env.wait_mac()
        admitted = [record.outcome.admitted for record in records]
        if shared != 110 or admitted != [False, False, True, True, False]:
            env.error(f"the model shares {shared} cells and admits {admitted}")
        await env.check_counters()
        await env.write(regs.SHARED_POOL, 14000)
        await env.write(regs.COMMIT, 1)
        await release_output(env)
        await env.finish(qpns=(qpn,))

    await watchdog(body(), 300000)


@cocotb.test()
async def headroom_shared_by_a_port(dut):
    """Two lossless priorities of one port draw on one headroom pool; the second finds it used by the first."""
    env = CovEnv(dut, seed=804, port=3)
    qpn = 0x000B21

    async def body():
        config = filler_config(lossless=(1 << 1) | (1 << 2), shared_pool=11, alpha=3)
        config["port_regs"][regs.P_HEADROOM] = 30
        await env.bring_up(qpns=(qpn,), **config)
        await block_output(env)
        records = []
        # 11 shared cells, then 11 and 11 headroom cells on priority 1, then priority 2 finds 8 left
        for psn, prio in enumerate((1, 1, 1, 2, 2)):
            records.append(await env.send(tagged(qpn, 700 if psn < 4 else 400, psn, prio)))
        await env.wait_mac()
        await ClockCycles(dut.clk, 100)
        admitted = [record.outcome.admitted for record in records]
        hdrm = [env.model.queues[env.qid(prio)].hdrm_used for prio in (1, 2)]
        if admitted != [True, True, True, False, True] or hdrm != [22, 7]:
            env.error(f"the model admits {admitted} with headroom {hdrm}")
        status = await env.read(regs.INT_STATUS)
        if not status >> regs.INT_LOSSLESS_DROP & 1:
            env.error(f"INT_STATUS 0x{status:02x} without LOSSLESS_DROP")
        await env.write(regs.INT_STATUS, 0x3F)
        await release_output(env)
        env.count_pfc(pfc_kinds(env.pfc_frames))
        await env.finish(qpns=(qpn,), expect_pfc=True)

    await watchdog(body(), 300000)


@cocotb.test()
async def checks_in_their_order(dut):
    """An unknown QP is found before the QP limit, and the QP limit before the pool, on lossy and lossless queues."""
    env = CovEnv(dut, seed=805, port=0)
    lossy_qp, lossless_qp, unknown = 0x000B31, 0x000B32, 0x000B33

    async def body():
        # ALPHA -8 over a pool of 250 cells leaves a threshold of 0, so the pool check fails
        config = filler_config(lossless=1 << 1, shared_pool=250)
        config["port_regs"][regs.P_HEADROOM] = 100
        for prio in (0, 1):
            config["queue_regs"][(prio, regs.Q_ALPHA)] = 0x8
        await env.bring_up(**config)
        await env.qp_install(lossy_qp, limit=1)
        await env.qp_install(lossless_qp, limit=1)
        await block_output(env)
        records = []
        for psn in range(3):
            records.append(await env.send(tagged(unknown, 300, psn, 0, ecn=1)))
            records.append(await env.send(tagged(lossy_qp, 300, psn, 0, ecn=1)))
            records.append(await env.send(tagged(unknown, 300, psn, 1, ecn=1)))
            records.append(await env.send(tagged(lossless_qp, 300, psn, 1, ecn=1 + psn % 2)))
        await env.wait_mac()
        reasons = [record.outcome.reason for record in records[:4]]
        if reasons != ["unknown_qp", "QPLIMIT", "unknown_qp", "ok"] or not records[3].outcome.meta.mark:
            env.error(f"the model gives {reasons}")
        hdrm = env.model.queues[env.qid(1)].hdrm_used
        if hdrm != 3 * records[3].outcome.meta.cells:
            env.error(f"the model holds {hdrm} headroom cells")
        await release_output(env)
        env.count_pfc(pfc_kinds(env.pfc_frames))
        await env.finish(qpns=(lossy_qp, lossless_qp), expect_pfc=True)

    await watchdog(body(), 300000)


@cocotb.test()
async def admits_by_pool_and_class(dut):
    """A hundred and more floor admits on a lossy and a lossless queue, with shared and headroom admits beside."""
    env = CovEnv(dut, seed=806, port=1)
    qpn = 0x000B41
    floors, shared, held = (0, 1), 2, 3

    async def body():
        queue_regs = {(prio, regs.Q_FLOOR): 400 for prio in floors}
        # priority 3 is in XOFF from its first cell, so it charges headroom, and a DRR quantum of 0 keeps its
        # packets queued so that it does not leave
        queue_regs[(held, regs.Q_XOFF)] = 0
        await env.bring_up(qpns=(qpn,), queue_regs=queue_regs,
                           port_regs={regs.P_CFG: (0xE << 8) | (7 << 1), regs.P_HEADROOM: 1000})
        await env.write(regs.DRR_QUANTUM + 4 * held, 0)
        for psn in range(120):
            for prio in floors + (shared, held):
                await env.send(tagged(qpn, 64, psn, prio))
        await env.wait_pending(120)
        stats = env.port_stats
        env.log.info("%d frames admitted by the model", stats["ADMIT"])
        if stats["ADMIT"] != 480 or not env.model.queues[env.qid(held)].xoff:
            env.error(f"the model admits {stats['ADMIT']} of 480 frames, or priority {held} is out of XOFF")

        # a priority that stops being lossless leaves XOFF
        await env.write(env.port_reg(regs.P_CFG), (0x6 << 8) | (7 << 1))
        await env.write(regs.DRR_QUANTUM + 4 * held, 2048)
        await env.wait_pending(0)
        await env.send(tagged(qpn, 64, 500, held))
        await ClockCycles(dut.clk, 300)
        env.count_pfc(pfc_kinds(env.pfc_frames))
        kinds = pfc_kinds(env.pfc_frames)
        if kinds != ["xoff", "xon"]:
            env.error(f"PFC frames {kinds}")
        await env.finish(qpns=(qpn,), expect_pfc=True)

    await watchdog(body(), 400000)


@cocotb.test()
async def lossless_shared_under_each_alpha_sign(dut):
    """Lossless queues take shared cells with a negative, zero and positive ALPHA, never headroom or XOFF."""
    env = CovEnv(dut, seed=807)
    qpn = 0x000B51
    # priority: ALPHA field (-1, 0, -4 and 2)
    alphas = {1: 0xF, 2: 0x0, 3: 0xC, 4: 0x2}

    async def body():
        config = filler_config(lossless=0x1E)
        for prio, alpha in alphas.items():
            config["queue_regs"][(prio, regs.Q_ALPHA)] = alpha
        await env.bring_up(qpns=(qpn,), **config)
        await block_output(env)
        records = []
        psn = 0
        for _ in range(6):
            for prio in alphas:
                records.append(await env.send(tagged(qpn, 200, psn, prio)))
                psn += 1
        await env.wait_mac()
        await ClockCycles(dut.clk, 200)

        # the model must see the shared pool take every cell
        if not all(record.outcome.admitted for record in records):
            env.error("the model drops a lossless frame with the shared pool nearly empty")
        cells = sum(record.outcome.meta.cells for record in records) // len(alphas)
        for prio in alphas:
            queue = env.model.queues[prio]
            used = (queue.floor_used, queue.shared_used, queue.hdrm_used)
            if used != (0, cells, 0) or queue.xoff:
                env.error(f"priority {prio}: the model holds floor, shared and headroom cells {used}, "
                          f"{cells} shared expected")
        await env.check_counters()
        await release_output(env)
        await env.finish(qpns=(qpn,))

    await watchdog(body(), 300000)


@cocotb.test()
async def overrun_under_header_storm(dut):
    """Minimum frames of a lossless and a lossy priority on every port at a beat every cycle, with cr_tvalid held
    high and QP reads waiting, fill the admission queue; every frame it drops is counted in DROP_OVERRUN alone."""
    ports = len(dut.mac_rx_tvalid)
    env = RateEnv(dut, 808, ports, len(dut.mac_rx_tdata) // ports, None)

    async def body():
        await env.bring_up_rate()
        # DSCP 0 and 8 map to priorities 0 and 1, and only priority 0 is lossless. Every third frame is lossy, so
        # that the drops, which follow the 16-cycle period of the reserved cycles, fall on both classes.
        for port in range(ports):
            await env.write(regs.port_reg(port, regs.P_CFG), (1 << 8) | 1)
        await env.write(regs.COMMIT, 1)
        env.credit_hold = True
        held = HeldCredits(env, QPNS[0])
        credits = cocotb.start_soon(held.run())
        await ClockCycles(dut.clk, 200)

        # header events arrive every cycle but get at most 15 of every 16 while returns and reads wait
        per_port = STORM_FRAMES // ports
        for port in range(ports):
            wires = [packets.with_fcs(packets.roce_sized(QPNS[port], 60, psn=psn, dscp=0 if psn % 3 else 8))
                     for psn in range(per_port)]
            env.load_wire(port, wires)
        reads = 0
        while any(feed.pending() for feed in env.feeds) or env.driver.busy():
            await env.qp_read(QPNS[1] & 0xFFF)
            reads += 1
        await ClockCycles(dut.clk, 300)
        held.running = False
        await credits
        env.credit_hold = False

        figures = await env.finish_rate(strict=False)
        env.report("minimum frames with a header event every cycle", figures)
        lossless = sum(1 for outcome in env.lost if outcome.meta.aprio == 0)
        env.log.info("%d QP reads and %d credit returns during the storm, %d lossless and %d lossy frames lost",
                     reads, held.accepted, lossless, len(env.lost) - lossless)
        counters = figures["counters"]
        overrun = counters["DROP_OVERRUN"]
        overflow = sum(port["DROP_OVERFLOW"] for port in figures["ports"])
        if not overrun:
            env.error("no DROP_OVERRUN with a header event every cycle and the reserved cycles busy")
        if overflow:
            env.error(f"DROP_OVERFLOW {overflow} with frames of one cell")
        if overrun != len(env.lost):
            env.error(f"DROP_OVERRUN {overrun}, {len(env.lost)} frames lost")
        if any(outcome.meta.aprio > 1 for outcome in env.lost):
            env.error("a frame of a priority that was not sent lost")
        if any(counters[reason] for reason in regs.DROP_REASONS):
            env.error(f"queue drop counters {counters} with only overrun drops")
        status = await env.read(regs.INT_STATUS)
        if status >> regs.INT_LOSSLESS_DROP & 1:
            env.error(f"INT_STATUS 0x{status:02x} raises LOSSLESS_DROP for overrun drops")
        env.check()

    await watchdog(body(), 400000)


@cocotb.test()
async def cap_on_both_classes(dut):
    """With the buffer filled close to the cap, lossless and lossy frames that would fit their floors are dropped for
    the cap, and a lossless one raises LOSSLESS_DROP."""
    env = CovEnv(dut, seed=809)
    qpn = 0x000B61
    fill_prio, lossless_prio = 0, 1

    async def body():
        # both queues take every cell on their floors, so only the cap can refuse a frame
        queue_regs = {(fill_prio, regs.Q_FLOOR): 16383, (lossless_prio, regs.Q_FLOOR): 16383}
        await env.bring_up(qpns=(qpn,), shared_pool=0, queue_regs=queue_regs,
                           port_regs={regs.P_CFG: (1 << lossless_prio) << 8 | fill_prio << 1})
        env.driver.set_rate(0, None)
        env.host.pause = True
        env.credit_hold = True

        frames, rest = divmod(CAP_FILL, JUMBO_CELLS)
        for index in range(frames):
            await env.send(packets.udp_sized(64 * JUMBO_CELLS - 4, seed=index))
        await env.send(packets.udp_sized(64 * rest - 4, seed=frames))
        await env.wait_mac()
        await ClockCycles(dut.clk, 400)
        if env.model.charged_total != CAP_FILL:
            env.error(f"the model charges {env.model.charged_total} cells after the fill, {CAP_FILL} planned")

        # each probe is decided alone, with no cells of another frame held
        records = []
        for psn in range(6):
            records.append(await env.send(tagged(qpn, PROBE_LENGTH, psn, lossless_prio)))
            await env.wait_mac()
            await ClockCycles(dut.clk, 100)
        for index in range(4):
            records.append(await env.send(packets.udp_sized(PROBE_LENGTH, seed=100 + index)))
            await env.wait_mac()
            await ClockCycles(dut.clk, 100)
        reasons = [record.outcome.reason for record in records]
        if reasons != ["ok"] + ["CAP"] * 9:
            env.error(f"the model gives {reasons}")

        await env.check_counters()
        await check_interrupt(env, regs.INT_LOSSLESS_DROP, "LOSSLESS_DROP")
        env.model.int_status = 0
        await release_output(env)
        await env.finish(qpns=(qpn,))

    await watchdog(body(), 600000)
