import cocotb
from cocotb.triggers import FallingEdge

from pfc_bench import CNT_W, PRIOS, PfcBench, pack

XOFF_LATENCY_LIMIT = 20
UNIT_LATENCY_BUDGET = 3


def queue(bench, prio, port=None):
    port = bench.num_ports - 1 if port is None else port
    return port * PRIOS + prio


def set_thresholds(bench, qid, floor=10, xoff=20, xon=5):
    bench.floor[qid] = floor
    bench.xoff[qid] = xoff
    bench.xon[qid] = xon


def below_xon(bench, qid, occ):
    return occ < bench.floor[qid] + bench.xon[qid] or occ == 0


async def wait_req(bench, port, limit):
    start = bench.cycle
    while bench.cycle - start < limit:
        if (bench.req_trace[-1] >> port) & 1:
            return bench.cycle
        await bench.wait(1)
    return None


async def wait_frames(bench, port, count, limit=2000):
    start = bench.cycle
    while len(bench.frames(port)) < count:
        assert bench.cycle - start < limit, f"port {port}: {len(bench.frames(port))} frames, waited for {count}"
        await bench.wait(1)


def check_frame(bench, frame, port, xoff_prios, xon_prios=()):
    fields = frame.parse()
    assert fields["sa"] == bench.mac_addr[port], f"source {fields['sa']:#x}"
    cev = 0
    for prio in list(xoff_prios) + list(xon_prios):
        cev |= 1 << prio
    assert fields["cev"] == cev, f"enable vector {fields['cev']:#04x}, expected {cev:#04x}"
    for prio in range(PRIOS):
        want = bench.quanta[port] if prio in xoff_prios else 0
        assert fields["times"][prio] == want, f"priority {prio} time {fields['times'][prio]:#x}, expected {want:#x}"
    beats = 1 if bench.keep_w >= 60 else -(-60 // bench.keep_w)
    assert frame.beats == beats


async def start(dut, **changes):
    bench = PfcBench(dut)
    for name, value in changes.items():
        setattr(bench, name, value)
    await bench.start()
    return bench


@cocotb.test()
async def xoff_frame_and_latency(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 3)
    set_thresholds(bench, qid)
    bench.lossless[port] = (1 << 3) | (1 << 5)
    bench.quanta[port] = 0x1234
    await bench.start()

    # a priority outside the lossless mask never pauses
    await bench.enqueue(queue(bench, 4), 500)
    await bench.wait(30)
    assert not bench.frames(port) and not bench.req_trace[-1]

    # below the threshold: floor + xoff = 30 is not exceeded
    await bench.enqueue(qid, 30)
    await bench.wait(30)
    assert not bench.req_trace[-1] and not bench.xoff_now(qid)

    enq_cycle = await bench.enqueue(qid, 31)
    req_cycle = await wait_req(bench, port, XOFF_LATENCY_LIMIT + 1)
    assert req_cycle is not None, "no pfc_req within 20 cycles of the crossing"
    latency = req_cycle - enq_cycle
    dut._log.info("xoff request %d cycles after ad_enq_valid", latency)
    assert latency <= XOFF_LATENCY_LIMIT
    assert latency <= UNIT_LATENCY_BUDGET, f"the generator takes {latency} cycles of the 20"

    await wait_frames(bench, port, 1)
    check_frame(bench, bench.frames(port)[0], port, [3])
    await bench.wait(5)
    assert bench.ev_xoff[port] == 1 and bench.ev_xon[port] == 0

    # a second packet above the threshold changes nothing
    await bench.enqueue(qid, 40)
    await bench.wait(50)
    assert len(bench.frames(port)) == 1
    for other in range(bench.num_ports - 1):
        assert not bench.frames(other), f"port {other} sent a frame"


@cocotb.test()
async def xon_hysteresis(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 6)
    set_thresholds(bench, qid, floor=10, xoff=20, xon=5)
    bench.lossless[port] = 1 << 6
    await bench.start()

    await bench.enqueue(qid, 35)
    await wait_frames(bench, port, 1)
    check_frame(bench, bench.frames(port)[0], port, [6])

    # between xon and xoff the queue stays paused
    await bench.set_occ(qid, 20)
    await bench.wait(40)
    assert bench.xoff_now(qid) and len(bench.frames(port)) == 1

    # below xon but still holding headroom cells: stays paused
    await bench.set_occ(qid, 12, hdrm_nz=1)
    await bench.wait(40)
    assert bench.xoff_now(qid) and len(bench.frames(port)) == 1

    # equal to floor + xon is not below it
    await bench.set_occ(qid, 15, hdrm_nz=0)
    await bench.wait(40)
    assert bench.xoff_now(qid)

    await bench.set_occ(qid, 14)
    await wait_frames(bench, port, 2)
    assert not bench.xoff_now(qid)
    check_frame(bench, bench.frames(port)[1], port, [], [6])
    await bench.wait(5)
    assert bench.ev_xoff[port] == 1 and bench.ev_xon[port] == 1

    # the priority has been reported, so the next frame leaves it out
    await bench.wait(100)
    assert len(bench.frames(port)) == 2
    assert not (bench.busy_trace[-1] >> port) & 1, "pf_busy stays high on an idle port"


@cocotb.test()
async def xon_with_zero_thresholds(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 3)
    set_thresholds(bench, qid, floor=0, xoff=3, xon=0)
    bench.lossless[port] = 1 << 3
    await bench.start()

    await bench.enqueue(qid, 4)
    await wait_frames(bench, port, 1)
    check_frame(bench, bench.frames(port)[0], port, [3])

    # with FLOOR + XON = 0 any cell left keeps the queue paused
    await bench.set_occ(qid, 1)
    await bench.wait(40)
    assert bench.xoff_now(qid) and len(bench.frames(port)) == 1

    # the empty queue leaves
    await bench.set_occ(qid, 0)
    await wait_frames(bench, port, 2, limit=40)
    assert not bench.xoff_now(qid)
    check_frame(bench, bench.frames(port)[1], port, [], [3])
    await bench.wait(5)
    assert bench.ev_xoff[port] == 1 and bench.ev_xon[port] == 1


@cocotb.test()
async def headroom_charge_enters_xoff(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 2)
    set_thresholds(bench, qid, floor=100, xoff=1000, xon=50)
    bench.lossless[port] = 1 << 2
    await bench.start()

    enq_cycle = await bench.enqueue(qid, 20, hdrm=True)
    req_cycle = await wait_req(bench, port, XOFF_LATENCY_LIMIT + 1)
    assert req_cycle is not None and req_cycle - enq_cycle <= UNIT_LATENCY_BUDGET
    await wait_frames(bench, port, 1)
    check_frame(bench, bench.frames(port)[0], port, [2])

    # far below xon, but headroom cells keep it paused until they are gone
    await bench.set_occ(qid, 1)
    await bench.wait(60)
    assert bench.xoff_now(qid)
    await bench.set_occ(qid, 1, hdrm_nz=0)
    await wait_frames(bench, port, 2)
    check_frame(bench, bench.frames(port)[1], port, [], [2])


@cocotb.test()
async def leave_waits_for_decision(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 1)
    other = queue(bench, 6)
    set_thresholds(bench, qid, floor=10, xoff=20, xon=5)
    bench.lossless[port] = (1 << 1) | (1 << 6)
    await bench.start()

    def paused(cycle, which=qid):
        return (bench.xoff_trace[cycle - 1] >> which) & 1

    await bench.enqueue(qid, 35)
    await wait_frames(bench, port, 1)

    # the leave condition holds, but a frame of the queue is being decided
    await bench.set_pending([qid])
    await bench.set_occ(qid, 2, hdrm_nz=0)
    await bench.wait(30)
    assert bench.xoff_now(qid) and len(bench.frames(port)) == 1, "left XOFF while deciding"

    # the queue leaves in the cycle after the first one without a decision
    free = await bench.set_pending([])
    await bench.wait(5)
    assert paused(free) and not paused(free + 1), \
        f"decision cleared in cycle {free}, XOFF {[paused(c) for c in range(free - 1, free + 3)]}"
    await wait_frames(bench, port, 2)
    check_frame(bench, bench.frames(port)[1], port, [], [1])

    # a decision of another queue does not hold the leave
    await bench.enqueue(qid, 35)
    await wait_frames(bench, port, 3)
    await bench.set_pending([other])
    await bench.set_occ(qid, 2)
    cycle = bench.cycle
    await bench.wait(5)
    assert not paused(cycle + 1), "a decision of another queue held the leave"
    await bench.set_pending([])
    await wait_frames(bench, port, 4)

    # removal from the lossless mask does not wait for a decision
    await bench.enqueue(qid, 35)
    await wait_frames(bench, port, 5)
    await bench.set_pending([qid])
    await bench.set_occ(qid, 2)
    await bench.wait(10)
    assert bench.xoff_now(qid)
    bench.lossless[port] = 1 << 6
    await bench.configure()
    removed = bench.cycle
    await bench.wait(5)
    assert paused(removed) and not paused(removed + 1), "the lossless removal waited for the decision"
    await bench.set_pending([])
    await wait_frames(bench, port, 6)
    check_frame(bench, bench.frames(port)[5], port, [], [1])


@cocotb.test()
async def refresh_period(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 0)
    set_thresholds(bench, qid)
    refresh = 300
    bench.lossless[port] = 0xFF
    bench.refresh[port] = refresh
    await bench.start()
    bench.macs[port].ready_rate = 0.6

    await bench.enqueue(qid, 100)
    await wait_frames(bench, port, 6, limit=6 * (refresh + 40))
    frames = bench.frames(port)
    for frame in frames:
        check_frame(bench, frame, port, [0])
    gaps = [b.gnt_cycle - a.gnt_cycle for a, b in zip(frames, frames[1:])]
    dut._log.info("refresh gaps %s", gaps)
    for gap in gaps:
        assert refresh <= gap <= refresh + 2, f"refresh gap {gap} for REFRESH {refresh}"
    await bench.wait(3)
    assert bench.ev_xoff[port] == len(bench.frames(port))

    # once the priority resumes, one xon frame and the timer stops
    await bench.set_occ(qid, 0)
    count = len(bench.frames(port))
    await wait_frames(bench, port, count + 1)
    check_frame(bench, bench.frames(port)[count], port, [], [0])
    await bench.wait(2 * refresh)
    assert len(bench.frames(port)) == count + 1
    assert not (bench.busy_trace[-1] >> port) & 1


@cocotb.test()
async def refresh_below_frame_time(dut):
    """A REFRESH of a few cycles: refresh frames follow each other as closely as the frames allow."""
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 1)
    set_thresholds(bench, qid)
    bench.lossless[port] = 0xFF
    bench.refresh[port] = 0
    await bench.start()
    await bench.enqueue(qid, 100)
    beats = 1 if bench.keep_w >= 60 else -(-60 // bench.keep_w)

    for refresh in (0, 1, 2, 3, 0):
        bench.refresh[port] = refresh
        await bench.configure()
        # the frame in flight may still have been timed with the previous value
        count = len(bench.frames(port)) + 2
        await wait_frames(bench, port, count + 6, limit=100)
        frames = bench.frames(port)[count:]
        for frame in frames:
            check_frame(bench, frame, port, [1])
        gaps = [b.gnt_cycle - a.gnt_cycle for a, b in zip(frames, frames[1:])]
        dut._log.info("REFRESH %d: grant gaps %s", refresh, gaps)
        for gap in gaps:
            assert refresh <= gap <= max(refresh, beats) + 2, f"refresh gap {gap} for REFRESH {refresh}"

    # a refresh frame may still be on its way when the priority resumes, and the xon frame ends the run
    await bench.set_occ(qid, 0)
    await bench.wait(20)
    count = len(bench.frames(port))
    check_frame(bench, bench.frames(port)[-1], port, [], [1])
    await bench.wait(20)
    assert len(bench.frames(port)) == count


@cocotb.test()
async def crossing_with_refresh_expiry(dut):
    """A threshold crossing in the cycle the refresh timer fires gives one frame with both."""
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    first = queue(bench, 1)
    second = queue(bench, 2)
    third = queue(bench, 4)
    for qid in (first, second, third):
        set_thresholds(bench, qid)
    refresh = 200
    bench.lossless[port] = 0xFF
    bench.refresh[port] = refresh
    await bench.start()

    # enqueue-to-request latency
    enq_cycle = await bench.enqueue(first, 100)
    req_cycle = await wait_req(bench, port, XOFF_LATENCY_LIMIT + 1)
    enq_latency = req_cycle - enq_cycle

    # grant-to-request period of the refresh timer
    await wait_frames(bench, port, 3, limit=4 * refresh)
    frames = bench.frames(port)
    period = frames[2].req_cycle - frames[1].gnt_cycle
    assert frames[2].req_cycle - frames[1].gnt_cycle == frames[1].req_cycle - frames[0].gnt_cycle
    dut._log.info("enqueue latency %d, refresh request %d cycles after a grant", enq_latency, period)

    # the crossing lands in the cycle the timer fires
    await bench.enqueue(second, 100, at=frames[2].gnt_cycle + period - enq_latency)
    await wait_frames(bench, port, 4, limit=2 * refresh)
    frame = bench.frames(port)[3]
    assert frame.req_cycle == frames[2].gnt_cycle + period
    check_frame(bench, frame, port, [1, 2])
    await bench.wait(refresh // 2)
    assert len(bench.frames(port)) == 4, "the crossing and the expiry gave two frames"

    # one cycle earlier is also one frame
    await bench.enqueue(third, 100, at=frame.gnt_cycle + period - enq_latency - 1)
    await wait_frames(bench, port, 5, limit=2 * refresh)
    check_frame(bench, bench.frames(port)[4], port, [1, 2, 4])
    await bench.wait(refresh // 2)
    assert len(bench.frames(port)) == 5
    await bench.wait(5)
    assert bench.ev_xoff[port] == 5 and bench.ev_xon[port] == 0


@cocotb.test()
async def frame_built_at_grant(dut):
    """Changes while the request waits at the MAC go out in that same frame."""
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    for prio in range(PRIOS):
        set_thresholds(bench, queue(bench, prio))
    bench.lossless[port] = 0xFF
    bench.quanta[port] = 0x0400
    await bench.start()
    bench.macs[port].grant_delay = 60

    await bench.enqueue(queue(bench, 1), 100)
    await bench.wait(10)
    await bench.enqueue(queue(bench, 2), 100)
    await bench.wait(10)
    await bench.set_occ(queue(bench, 1), 0)
    await bench.wait(5)
    await bench.enqueue(queue(bench, 7), 100)
    await wait_frames(bench, port, 1)
    frame = bench.frames(port)[0]
    assert frame.gnt_cycle - frame.req_cycle == 60
    check_frame(bench, frame, port, [2, 7], [1])
    await bench.wait(200)
    assert len(bench.frames(port)) == 1

    # a change in the grant cycle itself needs a frame of its own
    bench.macs[port].grant_delay = 0
    await bench.set_occ(queue(bench, 2), 0)
    await wait_frames(bench, port, 2)
    check_frame(bench, bench.frames(port)[1], port, [7], [2])
    await bench.set_occ(queue(bench, 7), 0)
    await wait_frames(bench, port, 3)
    check_frame(bench, bench.frames(port)[2], port, [], [7])


@cocotb.test()
async def storm_watchdog(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    first = queue(bench, 3)
    second = queue(bench, 5)
    for qid in (first, second):
        set_thresholds(bench, qid)
    bench.lossless[port] = 0xFF
    await bench.start()
    bench.tick_period = 20
    dut.cs_wd_time.value = 4

    await bench.enqueue(first, 100)
    await wait_frames(bench, port, 1)

    # steady reads keep the watchdog quiet
    for _ in range(20):
        start = await bench.release(first)
        await bench.wait(30)
    assert not bench.storm_cycles and bench.xoff_now(first)

    # no read for WATCHDOG_TIME microseconds, with a decision of the queue held,
    # which the watchdog does not wait for
    await bench.set_pending([first])
    while not bench.storm_cycles:
        assert bench.cycle - start < 7 * 20, "no storm after the watchdog time"
        await bench.wait(1)
    elapsed = bench.storm_cycles[0] - start
    assert 4 * 20 <= elapsed <= 5 * 20 + 4, f"storm {elapsed} cycles after the last read"
    await bench.wait(2)
    drop = (int(dut.pf_drop_mode.value) >> first) & 1
    assert drop and not bench.xoff_now(first)
    await bench.set_pending([])
    await wait_frames(bench, port, 2)
    check_frame(bench, bench.frames(port)[1], port, [], [3])
    assert len(bench.storm_cycles) == 1

    # arrivals in drop mode do not pause again, and drop mode ends when the queue empties
    await bench.enqueue(first, 120)
    await bench.wait(20)
    assert not bench.xoff_now(first)
    await bench.set_occ(first, 0)
    await bench.wait(3)
    assert not (int(dut.pf_drop_mode.value) >> first) & 1

    # two queues tripping on one tick are counted once each
    await bench.enqueue(first, 100)
    await bench.enqueue(second, 100)
    await bench.wait(8 * 20)
    assert len(bench.storm_cycles) == 3
    assert bench.storm_cycles[1] != bench.storm_cycles[2]
    mode = int(dut.pf_drop_mode.value)
    assert (mode >> first) & 1 and (mode >> second) & 1
    await bench.set_occ(first, 0)
    await bench.set_occ(second, 0)

    # the watchdog is off at zero
    dut.cs_wd_time.value = 0
    await bench.wait(3)
    await bench.enqueue(first, 100)
    await bench.wait(10 * 20)
    assert len(bench.storm_cycles) == 3 and bench.xoff_now(first)


@cocotb.test()
async def lossless_mask_removal(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 4)
    set_thresholds(bench, qid)
    bench.lossless[port] = 1 << 4
    await bench.start()

    await bench.enqueue(qid, 200)
    await wait_frames(bench, port, 1)
    bench.lossless[port] = 0
    await bench.configure()
    await wait_frames(bench, port, 2)
    check_frame(bench, bench.frames(port)[1], port, [], [4])
    assert not bench.xoff_now(qid)


@cocotb.test()
async def busy_follows_pause_work(dut):
    bench = PfcBench(dut)
    port = bench.num_ports - 1
    qid = queue(bench, 0)
    set_thresholds(bench, qid)
    bench.lossless[port] = 1
    await bench.start()
    bench.tick_period = 10

    # events that change nothing leave the port idle
    await bench.enqueue(qid, 5)
    await bench.release(qid)
    await bench.wait(50)
    assert not any(bench.busy_trace[-60:]), "pf_busy rose without pause work"

    await bench.enqueue(qid, 100)
    await bench.wait(5)
    assert (bench.busy_trace[-1] >> port) & 1
    bench.macs[port].enabled = False
    await bench.set_occ(qid, 0)
    await bench.wait(20)
    assert (bench.busy_trace[-1] >> port) & 1, "pf_busy fell with a request pending"
    bench.macs[port].enabled = True
    await wait_frames(bench, port, 2)
    await bench.wait(5)
    assert not (bench.busy_trace[-1] >> port) & 1


@cocotb.test()
async def random_traffic(dut):
    """Random enqueues, drains and grants on every port, checked against the pause rules."""
    import random

    bench = PfcBench(dut)
    for qid in range(bench.nq):
        set_thresholds(bench, qid, floor=random.randrange(0, 20), xoff=random.randrange(10, 60),
                       xon=random.randrange(0, 10))
    for port in range(bench.num_ports):
        bench.lossless[port] = random.getrandbits(8) | 1
        bench.refresh[port] = random.randrange(60, 200)
        bench.quanta[port] = random.getrandbits(16) | 1
    await bench.start()
    for mac in bench.macs:
        mac.grant_delay = random.randrange(0, 12)
        mac.ready_rate = 0.7

    cycles = 6000
    enq_log = []
    hdrm_log = []
    occ_log = []
    pend_log = []
    mark = bench.cycle
    # a decision flags its queue on ad_pp_pending, and one that admits is
    # reported on ad_enq in the next cycle
    deciding = None
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        admitted = deciding if deciding is not None and random.random() < 0.8 else None
        deciding = random.randrange(bench.nq) if random.random() < 0.06 else None
        enq = admitted is not None
        qid = admitted if enq else random.randrange(bench.nq)
        high = bench.floor[qid] + bench.xoff[qid]
        hdrm = False
        if enq:
            occ = random.randrange(0, high + 20)
            hdrm = random.random() < 0.2
            bench.occ[qid] = occ
            bench.hdrm_nz[qid] = int(hdrm) | (bench.hdrm_nz[qid] if occ else 0)
            dut.ad_enq_valid.value = 1
            dut.ad_enq_qid.value = qid
            dut.ad_enq_hdrm.value = int(hdrm)
        else:
            dut.ad_enq_valid.value = 0
            dut.ad_enq_hdrm.value = 0
            if random.random() < 0.05:
                drain = bench.occ[qid] if random.random() < 0.3 else random.randrange(1, 40)
                bench.occ[qid] = max(0, bench.occ[qid] - drain)
                if bench.occ[qid] == 0 or random.random() < 0.3:
                    bench.hdrm_nz[qid] = 0
                # a frame of a paused queue decided as it drains, which holds its leave
                if (bench.xoff_trace[-1] >> qid) & 1 and random.random() < 0.5:
                    deciding = qid
        pending = [int(q == deciding) for q in range(bench.nq)]
        dut.ad_pp_occ.value = pack(bench.occ, CNT_W)
        dut.ad_pp_hdrm_nz.value = pack(bench.hdrm_nz, 1)
        dut.ad_pp_pending.value = pack(pending, 1)
        enq_log.append((int(enq), qid if enq else None, int(hdrm)))
        hdrm_log.append(list(bench.hdrm_nz))
        occ_log.append(list(bench.occ))
        pend_log.append(pending)
    await FallingEdge(dut.clk)
    dut.ad_enq_valid.value = 0
    dut.ad_pp_pending.value = 0
    await bench.wait(400)

    def paused(cycle):
        return bench.xoff_trace[cycle - 1]

    first_cycle = mark + 1
    for step, (enq, qid, hdrm) in enumerate(enq_log):
        cycle = first_cycle + step
        if not enq:
            continue
        port = qid // PRIOS
        lossless = (bench.lossless[port] >> (qid % PRIOS)) & 1
        crossing = hdrm or occ_log[step][qid] > bench.floor[qid] + bench.xoff[qid]
        if lossless and crossing:
            seen = any((paused(cycle + k) >> qid) & 1 for k in range(1, UNIT_LATENCY_BUDGET + 1))
            assert seen, f"queue {qid} not paused after the crossing in cycle {cycle}"
    held = 0
    for step in range(len(occ_log) - 3):
        cycle = first_cycle + step
        for qid in range(bench.nq):
            quiet = all(
                not hdrm_log[s][qid] and below_xon(bench, qid, occ_log[s][qid])
                and not (enq_log[s][0] and enq_log[s][1] == qid) and not pend_log[s][qid]
                for s in range(step, step + 3)
            )
            if quiet:
                assert not (paused(cycle + 3) >> qid) & 1, f"queue {qid} still paused in cycle {cycle + 3}"
            # a queue whose leave condition is met while it decides a frame stays paused
            met = not hdrm_log[step][qid] and below_xon(bench, qid, occ_log[step][qid])
            if met and pend_log[step][qid] and (paused(cycle) >> qid) & 1:
                held += 1
                assert (paused(cycle + 1) >> qid) & 1, f"queue {qid} left XOFF while deciding in cycle {cycle}"
    dut._log.info("%d cycles with a leave held by a decision", held)
    assert held, "the traffic never held a leave for a decision"

    # a refresh can be on the wire when the traffic ends, so the counts are taken between frames
    for _ in range(1000):
        if all(mac.streaming is None for mac in bench.macs):
            break
        await bench.wait(1)

    # every frame carries the live state at its grant and the priorities that left since the last frame
    for port in range(bench.num_ports):
        frames = bench.frames(port)
        assert frames, f"port {port} sent no frame"
        previous = None
        for frame in frames:
            fields = frame.parse()
            live = (paused(frame.gnt_cycle) >> (port * PRIOS)) & 0xFF
            left = 0
            first = previous.gnt_cycle if previous else 1
            for cycle in range(first, frame.gnt_cycle):
                before = (paused(cycle) >> (port * PRIOS)) & 0xFF
                after = (paused(cycle + 1) >> (port * PRIOS)) & 0xFF
                left |= before & ~after
            assert fields["cev"] == live | left, f"port {port} frame at {frame.gnt_cycle}: cev {fields['cev']:#x}"
            for prio in range(PRIOS):
                want = bench.quanta[port] if (live >> prio) & 1 else 0
                assert fields["times"][prio] == want
            previous = frame
        assert bench.ev_xoff[port] + bench.ev_xon[port] == len(frames)
        dut._log.info("port %d: %d frames, %d with an xoff", port, len(frames), bench.ev_xoff[port])
