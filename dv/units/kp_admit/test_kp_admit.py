"""Pool boundaries and release order, each verdict stated outright."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'kp_qpctx'))

from adm_bench import AdmissionBench, CheckError, field_list, random_config, random_releases  # noqa: E402
from adm_model import (CNT_MAX, DR_CAP, DR_DROPMODE, DR_POOL, DR_QPLIMIT, ECT0,  # noqa: E402
                       EV_QPLIMIT, EV_UNKNOWN, Config)

SEED = 4242
CAP = 16384 - 256


def ports_of(dut):
    return int(dut.NUM_PORTS.value)


class Case:
    """One bench per case, with the clock started once per test."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = True

    async def bench(self, seed, cfg=None, **kw):
        cfg = cfg or Config(ports=ports_of(self.dut), **kw)
        bench = AdmissionBench(self.dut, cfg, seed, max_cycles=40000)
        bench.check_internal = True
        await bench.start(clock=self.clock)
        self.clock = False
        return bench


async def verdict(bench, **he):
    """Send one header event and return (admitted, drop reason or None)."""
    decisions = len(bench.dut_decisions)
    drops = len(bench.dut_drops)
    bench.send_header(bench.header(**he))
    await bench.drain()
    if len(bench.dut_decisions) != decisions + 1:
        raise CheckError('no decision for the header event')
    admitted = bench.dut_decisions[-1]['admit'] == 1
    reason = bench.dut_drops[-1][1] if len(bench.dut_drops) > drops else None
    return admitted, reason


def expect(got, admitted, reason, what):
    if got != (admitted, reason):
        raise CheckError(f'{what}: got {got}, expected {(admitted, reason)}')


async def release(bench, qid, count=1, both=False, cells=None):
    """Release from one queue for count cycles; cells makes the second a counted release."""
    plan = []
    for _ in range(count):
        if cells is not None:
            plan.append([qid if both else None, (qid, cells)])
        else:
            plan.append([qid, qid] if both else [qid])
    bench.release_plan = lambda b: plan.pop(0) if plan else []
    await bench.run(count + 3)
    bench.release_plan = None


def qid(port, prio):
    return port * 8 + prio


@cocotb.test()
async def floor_boundary(dut):
    """The floor exactly full admits, one more cell goes to the shared pool."""
    case = Case(dut)
    ports = ports_of(dut)
    port = ports - 1
    q = qid(port, 3)
    floor = [0] * (ports * 8)
    floor[q] = 4
    bench = await case.bench(SEED, floor=floor, shared_pool=0)
    expect(await verdict(bench, port=port, prio=3, cells=4), True, None, 'floor filled exactly')
    expect(await verdict(bench, port=port, prio=3, cells=1), False, DR_POOL, 'floor full, no pool')
    await release(bench, q)
    expect(await verdict(bench, port=port, prio=3, cells=1), True, None, 'one cell freed')
    # a charge split between floor and shared pool
    floor[q] = 4
    bench = await case.bench(SEED + 1, floor=floor, shared_pool=1)
    expect(await verdict(bench, port=port, prio=3, cells=5), True, None, 'floor 4 and shared 1')
    expect(await verdict(bench, port=port, prio=3, cells=1), False, DR_POOL, 'pool used up')


@cocotb.test()
async def shared_threshold(dut):
    """The dynamic threshold at alpha 0, +1, -2, -8 and 7, at its exact edge."""
    case = Case(dut)
    nq = ports_of(dut) * 8

    def alpha_of(a):
        values = [0] * nq
        values[5] = a
        return values

    # alpha 0, pool 20: shared_used must stay below 20 - shared_used
    bench = await case.bench(SEED + 2, alpha=alpha_of(0), shared_pool=20)
    expect(await verdict(bench, prio=5, cells=5), True, None, 'alpha 0, used 0')
    expect(await verdict(bench, prio=5, cells=5), True, None, 'alpha 0, used 5 < 15')
    expect(await verdict(bench, prio=5, cells=1), False, DR_POOL, 'alpha 0, used 10 = thr 10')
    # alpha 1, pool 30: thr = 2 * (30 - used)
    bench = await case.bench(SEED + 3, alpha=alpha_of(1), shared_pool=30)
    expect(await verdict(bench, prio=5, cells=19), True, None, 'alpha 1, used 0')
    expect(await verdict(bench, prio=5, cells=1), True, None, 'alpha 1, used 19 < 22')
    expect(await verdict(bench, prio=5, cells=1), False, DR_POOL, 'alpha 1, used 20 = thr 20')
    # alpha -2, pool 40: thr = (40 - used) >> 2
    bench = await case.bench(SEED + 4, alpha=alpha_of(-2), shared_pool=40)
    expect(await verdict(bench, prio=5, cells=4), True, None, 'alpha -2, used 0 < 10')
    expect(await verdict(bench, prio=5, cells=4), True, None, 'alpha -2, used 4 < 9')
    expect(await verdict(bench, prio=5, cells=1), False, DR_POOL, 'alpha -2, used 8 = thr 8')
    # alpha -8, pool 300: thr = 1 at first
    bench = await case.bench(SEED + 5, alpha=alpha_of(-8), shared_pool=300)
    expect(await verdict(bench, prio=5, cells=1), True, None, 'alpha -8, used 0 < 1')
    expect(await verdict(bench, prio=5, cells=1), False, DR_POOL, 'alpha -8, used 1 = thr 1')
    # alpha 7 saturates the threshold, the free cells still bound the charge
    bench = await case.bench(SEED + 6, alpha=alpha_of(7), shared_pool=CNT_MAX)
    expect(await verdict(bench, prio=5, cells=144), True, None, 'alpha 7, saturated threshold')
    bench = await case.bench(SEED + 7, alpha=alpha_of(7), shared_pool=10)
    expect(await verdict(bench, prio=5, cells=10), True, None, 'r equal to the free cells')
    expect(await verdict(bench, prio=5, cells=1), False, DR_POOL, 'no free cell left')


@cocotb.test()
async def headroom_boundary(dut):
    """Headroom exactly full admits, one more cell drops and interrupts."""
    case = Case(dut)
    ports = ports_of(dut)
    port = ports - 1
    q = qid(port, 2)
    lossless = [0] * (ports * 8)
    lossless[q] = 1
    headroom = [0] * ports
    headroom[port] = 6
    bench = await case.bench(SEED + 8, lossless=lossless, headroom=headroom, shared_pool=0)
    expect(await verdict(bench, port=port, prio=2, cells=3), True, None, 'headroom 3 of 6')
    expect(await verdict(bench, port=port, prio=2, cells=3), True, None, 'headroom 6 of 6')
    ints = bench.stats['drops'][DR_POOL]
    expect(await verdict(bench, port=port, prio=2, cells=1), False, DR_POOL, 'headroom exceeded')
    if bench.stats['drops'][DR_POOL] != ints + 1:
        raise CheckError('the lossless drop was not reported')
    # in XOFF a lossless queue goes to headroom although the pool has room
    bench = await case.bench(SEED + 9, lossless=lossless, headroom=headroom, shared_pool=100)
    bench.xoff[q] = 1
    expect(await verdict(bench, port=port, prio=2, cells=6), True, None, 'XOFF to headroom')
    expect(await verdict(bench, port=port, prio=2, cells=1), False, DR_POOL, 'XOFF, headroom full')
    bench.xoff[q] = 0
    expect(await verdict(bench, port=port, prio=2, cells=1), True, None, 'XON back to shared')
    # a lossy queue never uses headroom
    expect(await verdict(bench, port=port, prio=1, cells=200), False, DR_POOL, 'lossy over the pool')


@cocotb.test()
async def cap_boundary(dut):
    """The global cap counts held cells and is reached exactly."""
    case = Case(dut)
    ports = ports_of(dut)
    lossless = [0] * (ports * 8)
    lossless[1] = 1
    bench = await case.bench(SEED + 10, lossless=lossless, shared_pool=CNT_MAX, alpha=[7] * (ports * 8))
    bench.held = CAP - 5
    expect(await verdict(bench, prio=0, cells=5), True, None, 'cap reached exactly')
    expect(await verdict(bench, prio=0, cells=1), False, DR_CAP, 'cap exceeded')
    expect(await verdict(bench, prio=1, cells=1), False, DR_CAP, 'cap exceeded, lossless')
    bench.held = CAP - 6
    expect(await verdict(bench, prio=0, cells=1), True, None, 'held cells returned')


@cocotb.test()
async def qp_limit_boundary(dut):
    """The QP limit reached exactly admits; above it lossy drops, lossless marks."""
    case = Case(dut)
    ports = ports_of(dut)
    lossless = [0] * (ports * 8)
    lossless[4] = 1
    bench = await case.bench(SEED + 11, lossless=lossless, shared_pool=1000)
    qpn = (2 << 12) | 100
    bench.qp_write(100, 1, 2, limit=10)
    await bench.drain()
    expect(await verdict(bench, prio=0, roce=1, qpn=qpn, cells=10), True, None, 'limit reached')
    expect(await verdict(bench, prio=0, roce=1, qpn=qpn, cells=1), False, DR_QPLIMIT, 'limit exceeded')
    events = len(bench.dut_events)
    expect(await verdict(bench, prio=4, roce=1, qpn=qpn, cells=1, ecn=ECT0), True, None,
           'lossless over the limit')
    if bench.dut_decisions[-1]['mark'] != 1:
        raise CheckError('lossless frame over the QP limit was not marked')
    if not bench.dut_events[events][0][EV_QPLIMIT]:
        raise CheckError('QP_LIMIT_MARK was not counted')
    expect(await verdict(bench, prio=4, roce=1, qpn=qpn, cells=1, ecn=0), True, None,
           'lossless over the limit, not ECT')
    if bench.dut_decisions[-1]['mark'] != 0:
        raise CheckError('a not-ECT frame was marked')
    if not bench.dut_events[-1][0][EV_QPLIMIT]:
        raise CheckError('QP_LIMIT_MARK was not counted for a not-ECT frame')
    # limit 0 means none
    bench.qp_write(100, 1, 2, limit=0)
    await bench.drain()
    expect(await verdict(bench, prio=0, roce=1, qpn=qpn, cells=100), True, None, 'no limit')
    # unknown QP wins over drop mode, drop mode over the cap
    bench.dropmode[0] = 1
    events = len(bench.dut_events)
    expect(await verdict(bench, prio=0, roce=1, qpn=qpn + (1 << 12), cells=1), False, None, 'unknown QP')
    if not bench.dut_events[events][0][EV_UNKNOWN]:
        raise CheckError('unknown QP was not counted')
    bench.held = CAP
    expect(await verdict(bench, prio=0, roce=1, qpn=qpn, cells=1), False, DR_DROPMODE, 'drop mode')


@cocotb.test()
async def release_order(dut):
    """Releases take headroom first, then shared, then floor, two a cycle."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    q = qid(ports - 1, 6)
    lossless = [0] * nq
    lossless[q] = 1
    floor = [0] * nq
    floor[q] = 2
    headroom = [0] * ports
    headroom[ports - 1] = 10
    alpha = [7] * nq
    bench = await case.bench(SEED + 12, lossless=lossless, floor=floor, headroom=headroom,
                             shared_pool=100, alpha=alpha)
    port, prio = ports - 1, 6
    expect(await verdict(bench, port=port, prio=prio, cells=4), True, None, 'floor 2, shared 2')
    bench.xoff[q] = 1
    expect(await verdict(bench, port=port, prio=prio, cells=3), True, None, 'headroom 3')
    bench.xoff[q] = 0

    def pools():
        fu, su, hu, hpu, st = bench.read_pools()
        return fu[q], su[q], hu[q], hpu[ports - 1], st

    if pools() != (2, 2, 3, 3, 2):
        raise CheckError(f'start {pools()}')
    await release(bench, q, 1, both=True)
    if pools() != (2, 2, 1, 1, 2):
        raise CheckError(f'two releases from headroom: {pools()}')
    await release(bench, q, 1, both=True)
    if pools() != (2, 1, 0, 0, 1):
        raise CheckError(f'headroom then shared in one cycle: {pools()}')
    # a charge and two releases on one queue in the same cycle
    await bench.clear_of_slots()
    start = bench.cycle
    bench.release_plan = lambda b: [q, q] if b.cycle == start + 1 else []
    expect(await verdict(bench, port=port, prio=prio, cells=3), True, None, 'charge with releases')
    bench.release_plan = None
    if pools() != (1, 3, 0, 0, 3):
        raise CheckError(f'charge and releases summed: {pools()}')
    await release(bench, q, 1, both=True)
    if pools() != (1, 1, 0, 0, 1):
        raise CheckError(f'two releases from shared: {pools()}')
    await release(bench, q, 1, both=True)
    if pools() != (0, 0, 0, 0, 0):
        raise CheckError(f'shared then floor in one cycle: {pools()}')


@cocotb.test()
async def random_pools(dut):
    """Random headers and releases on tight pools, every counter checked each cycle."""
    ports = ports_of(dut)
    rng = random.Random(SEED + 13)
    clock = True
    for round_ in range(4):
        cfg = random_config(rng, ports, roomy=False)
        bench = AdmissionBench(dut, cfg, SEED + 20 + round_, max_cycles=20000)
        bench.check_internal = True
        await bench.start(clock=clock)
        clock = False
        bench.release_plan = random_releases(0.45, counted=0.3)

        def traffic(b):
            if not b.he_queue and b.rng.random() < 0.7:
                b.send_header(b.header(port=b.rng.randrange(ports), prio=b.rng.randrange(8),
                                       cells=b.rng.choice([1, 1, 2, 5, 20]), ecn=b.rng.randrange(4)))
            if b.rng.random() < 0.03:
                b.xoff[b.rng.randrange(b.nq)] ^= 1
            if b.rng.random() < 0.01:
                b.held = b.rng.choice([0, 0, CAP - 100, CAP - 10])

        await bench.run(6000, driver=traffic)
        bench.release_plan = None
        await bench.drain()
        dut._log.info(f'round {round_}: {bench.stats}')
        if bench.stats['admit'] == 0 or bench.stats['drops'][DR_POOL] == 0:
            raise CheckError(f'round {round_} reached too few cases: {bench.stats}')


@cocotb.test()
async def counted_release_order(dut):
    """A counted release takes headroom, then shared, then floor in one operation."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 2
    q = qid(port, prio)
    lossless = [0] * nq
    lossless[q] = 1
    floor = [0] * nq
    floor[q] = 5
    headroom = [0] * ports
    headroom[port] = 40
    bench = await case.bench(SEED + 30, lossless=lossless, floor=floor, headroom=headroom,
                             shared_pool=200, alpha=[7] * nq)
    expect(await verdict(bench, port=port, prio=prio, cells=25), True, None, 'floor 5, shared 20')
    bench.xoff[q] = 1
    expect(await verdict(bench, port=port, prio=prio, cells=30), True, None, 'headroom 30')
    bench.xoff[q] = 0

    def pools():
        fu, su, hu, hpu, st = bench.read_pools()
        return fu[q], su[q], hu[q], hpu[port], st, int(bench.dut.ad_charged.value)

    if pools() != (5, 20, 30, 30, 20, 55):
        raise CheckError(f'start {pools()}')
    await release(bench, q, cells=12)
    if pools() != (5, 20, 18, 18, 20, 43):
        raise CheckError(f'12 cells from headroom: {pools()}')
    # 18 from headroom, 20 from shared and 2 from the floor with one more single cell
    await release(bench, q, both=True, cells=39)
    if pools() != (3, 0, 0, 0, 0, 3):
        raise CheckError(f'a release across all three pools: {pools()}')
    await release(bench, q, cells=3)
    if pools() != (0, 0, 0, 0, 0, 0):
        raise CheckError(f'the floor emptied: {pools()}')


@cocotb.test()
async def counted_release_meets_charge(dut):
    """A counted release, a single release and a charge of one queue and QP in one cycle."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 4
    q = qid(port, prio)
    lossless = [0] * nq
    lossless[q] = 1
    floor = [0] * nq
    floor[q] = 3
    headroom = [0] * ports
    headroom[port] = 100
    qpn = (5 << 12) | 321
    for xoff in (0, 1):
        bench = await case.bench(SEED + 31 + xoff, lossless=lossless, floor=floor,
                                 headroom=headroom, shared_pool=300, alpha=[7] * nq)
        bench.qp_write(321, 1, 5)
        await bench.drain()
        expect(await verdict(bench, port=port, prio=prio, roce=1, qpn=qpn, cells=13), True, None,
               'floor 3, shared 10')
        bench.xoff[q] = 1
        expect(await verdict(bench, port=port, prio=prio, roce=1, qpn=qpn, cells=6), True, None,
               'headroom 6')
        bench.xoff[q] = xoff
        # the releases are driven one cycle ahead of the charge, because they
        # are registered on entry, so all three reach the counters together;
        # the rollback of the same QP enters the QP pipeline right behind
        await bench.clear_of_slots()
        start = bench.cycle
        bench.release_plan = lambda b: [q, (q, 9)] if b.cycle == start + 1 else []
        bench.unch_queue.append(dict(qpn=qpn, gen=1, cells=4))
        expect(await verdict(bench, port=port, prio=prio, roce=1, qpn=qpn, cells=7), True, None,
               'charge with a counted release')
        bench.release_plan = None
        fu, su, hu, hpu, st = bench.read_pools()
        # 10 released: headroom 6, shared 4; then 7 charged to shared or headroom
        want = (3, 13, 0, 0, 13) if not xoff else (3, 6, 7, 7, 6)
        got = (fu[q], su[q], hu[q], hpu[port], st)
        if got != want:
            raise CheckError(f'xoff {xoff}: pools {got}, expected {want}')
        if int(bench.dut.ad_charged.value) != 16:
            raise CheckError(f'xoff {xoff}: charged {int(bench.dut.ad_charged.value)}, expected 16')
        bench.qp_read(321)
        await bench.drain()
        occ = bench.responses[-1] >> 35 & 0x7FFF
        if occ != 13 + 6 + 7 - 4:
            raise CheckError(f'xoff {xoff}: QP occupancy {occ}, expected {13 + 6 + 7 - 4}')


COMMIT_RUN = 8


def commit_sets(ports):
    """Two sets for one lossless queue that judge a run of 3-cell frames apart.

    Under the old set every frame fills the floor of 4 and then the roomy
    shared pool. The new set has a floor of 10, a shared pool of 12 with
    alpha -2 and a headroom of 9, so the run goes to the floor, the pool,
    headroom and finally a drop, and its ECT frames that find the queue
    occupied are marked. A frame that mixed the sets would split or end
    differently.
    """
    nq = ports * 8
    port, prio = ports - 1, 3
    q = qid(port, prio)
    lossless = [0] * nq
    lossless[q] = 1
    old = Config(ports=ports, lossless=lossless, floor=[0] * nq, alpha=[0] * nq, shared_pool=40,
                 headroom=[0] * ports)
    new = Config(ports=ports, lossless=list(lossless), floor=[0] * nq, alpha=[0] * nq, shared_pool=12,
                 headroom=[0] * ports, ecn_min=[CNT_MAX] * nq, ecn_max=[CNT_MAX] * nq,
                 ecn_slope=[0] * nq)
    old.floor[q], old.alpha[q] = 4, 1
    new.floor[q], new.alpha[q], new.headroom[port] = 10, -2, 9
    new.ecn_min[q] = new.ecn_max[q] = 0
    return old, new, port, prio


async def commit_run(case, offset, pool_late=True):
    """A run of frames on one queue, back to back, with a COMMIT offset cycles after the first."""
    old, new, port, prio = commit_sets(ports_of(case.dut))
    bench = await case.bench(SEED + 40 + offset, cfg=old)
    await bench.clear_of_slots()
    bench.commit(new, bench.cycle + offset, pool_late=pool_late)
    for _ in range(COMMIT_RUN):
        bench.send_header(bench.header(port=port, prio=prio, cells=3, ecn=ECT0))
    await bench.drain()
    return tuple((res['admit'], res['drop'], res.get('f'), res.get('r'), res['to_hdrm'], res['mark'])
                 for _, res in bench.decisions)


@cocotb.test()
async def commit_boundary(dut):
    """A COMMIT in every cycle around a run of frames: each decision takes one whole set."""
    case = Case(dut)
    runs = {}
    for offset in range(-2, COMMIT_RUN + 3):
        runs[offset] = await commit_run(case, offset)
    all_old, all_new = runs[COMMIT_RUN + 2], runs[-2]
    if all_old == all_new:
        raise CheckError('the two sets judge the run alike')
    # the first frame fills an empty floor under either set, so a run split
    # after it matches the new one
    mixed = [offset for offset, run in runs.items() if run not in (all_old, all_new)]
    if len(mixed) < COMMIT_RUN - 2:
        raise CheckError(f'the boundary fell inside the run for offsets {mixed} only')


@cocotb.test()
async def commit_pool_early(dut):
    """The checks catch a shared pool that changes with the stage 1 set."""
    case = Case(dut)
    caught = []
    for offset in range(-2, COMMIT_RUN + 3):
        try:
            await commit_run(case, offset, pool_late=False)
        except CheckError:
            caught.append(offset)
    if not caught:
        raise CheckError('a decision that read the new pool with the old set went unnoticed')
    dut._log.info(f'pool moved with stage 1: caught at offsets {caught}')


DEPTH_MAX = (1 << 14) - 1


def depths(bench, count):
    return [d['enqd'] for d in bench.dut_decisions[-count:]]


@cocotb.test()
async def enqueue_depth_run(dut):
    """Back-to-back events of one queue take the charges ahead of them, forwarded."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 3
    q, other = qid(port, prio), qid(port, 5)
    floor = [0] * nq
    floor[q] = floor[other] = 4000
    bench = await case.bench(SEED + 50, floor=floor, shared_pool=0)
    # each depth is the sum of the charges of the queue admitted before it
    await bench.clear_of_slots()
    run = [1, 5, 20, 3, 255, 2, 7]
    for cells in run:
        bench.send_header(bench.header(port=port, prio=prio, cells=cells, ecn=ECT0))
    await bench.drain()
    want = [sum(run[:i]) for i in range(len(run))]
    if depths(bench, len(run)) != want:
        raise CheckError(f'run of one queue: depths {depths(bench, len(run))}, expected {want}')
    # another queue's charges between them are not counted
    start = sum(run)
    await bench.clear_of_slots()
    mixed = [(prio, 4), (5, 9), (prio, 6), (5, 1), (5, 2), (prio, 1)]
    for p, cells in mixed:
        bench.send_header(bench.header(port=port, prio=p, cells=cells))
    await bench.drain()
    want = [start, 0, start + 4, 9, 10, start + 10]
    if depths(bench, len(mixed)) != want:
        raise CheckError(f'two queues interleaved: depths {depths(bench, len(mixed))}, expected {want}')
    # a drop carries the depth it was judged on, and leaves the next one alone
    bench.dropmode[q] = 1
    expect(await verdict(bench, port=port, prio=prio, cells=3), False, DR_DROPMODE, 'drop mode')
    bench.dropmode[q] = 0
    expect(await verdict(bench, port=port, prio=prio, cells=2), True, None, 'after the drop')
    if depths(bench, 2) != [start + 11, start + 11]:
        raise CheckError(f'around a drop: depths {depths(bench, 2)}, expected {[start + 11] * 2}')


@cocotb.test()
async def enqueue_depth_releases(dut):
    """Releases of the queue in the cycles around back-to-back events, against the model."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 6
    q = qid(port, prio)
    floor = [0] * nq
    floor[q] = 3000
    bench = await case.bench(SEED + 51, floor=floor, shared_pool=500, alpha=[7] * nq)
    # one release a cycle from the queue while runs of four events arrive; the
    # bench checks every decision word, the depth included, against the model
    rng = random.Random(SEED + 52)
    bench.release_plan = random_releases(0.6, counted=0.4)
    for _ in range(40):
        await bench.clear_of_slots()
        for _ in range(4):
            bench.send_header(bench.header(port=port, prio=prio, cells=rng.choice([1, 2, 9, 40])))
        await bench.run(rng.randrange(1, 6))
    bench.release_plan = None
    await bench.drain()
    seen = {d['enqd'] for d in bench.dut_decisions}
    if len(seen) < 20:
        raise CheckError(f'only {len(seen)} distinct depths were seen')


@cocotb.test()
async def enqueue_depth_at_cap(dut):
    """The largest depth a queue can reach, the cap of 16,128 cells, is carried whole.

    The cap bounds every queue's occupancy below 16,383, so the saturation of
    the field is not reached here or by any traffic.
    """
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = 0, 1
    floor = [0] * nq
    floor[qid(port, prio)] = CAP
    bench = await case.bench(SEED + 53, floor=floor, shared_pool=0)
    total = 0
    while total < CAP:
        for _ in range(8):
            cells = min(255, CAP - total)
            if cells:
                bench.send_header(bench.header(port=port, prio=prio, cells=cells))
            total += cells
        await bench.drain()
    expect(await verdict(bench, port=port, prio=prio, cells=1), False, DR_CAP, 'queue at the cap')
    if depths(bench, 1) != [CAP]:
        raise CheckError(f'depth at the cap {depths(bench, 1)}, expected {[CAP]}')
    if CAP > DEPTH_MAX:
        raise CheckError('the cap is above the depth field')


READ_ONLY = 0x10
READ_FIRST = 0x0D
SEND_ONLY = 0x04
CARVE_QPN = (3 << 12) | 77


async def carve_bench(case, seed, carve, qp_limit=0, **kw):
    """A bench with the given CARVE per port and one known QP for the READ responses."""
    ports = ports_of(case.dut)
    bench = await case.bench(seed, carve=carve, **kw)
    bench.qp_write(CARVE_QPN & 0xFFF, 1, CARVE_QPN >> 12, limit=qp_limit)
    await bench.drain()
    if len(carve) != ports:
        raise CheckError('one CARVE per port')
    return bench


def response(port, prio, cells, opcode=READ_ONLY, ecn=0):
    return dict(port=port, prio=prio, roce=1, qpn=CARVE_QPN, opcode=opcode, cells=cells, ecn=ecn)


async def carve_verdict(bench, **he):
    """Send one header event and return (admitted, carved, drop reason or None)."""
    admitted, reason = await verdict(bench, **he)
    return admitted, bench.dut_decisions[-1]['carve'] == 1, reason


def expect_carve(got, admitted, carved, reason, what):
    if got != (admitted, carved, reason):
        raise CheckError(f'{what}: got {got}, expected {(admitted, carved, reason)}')


def carve_counts(bench, port, q):
    """carve_used of the queue, carve_port_used of the port and the queue's pools."""
    fu, su, hu, hpu, st = bench.read_pools()
    carve_used = bench.read_carve()[q]
    carve_port = int(bench.dut.u_admit.u_queue.g_carve[port].carve_used.value)
    return dict(carve=carve_used, port=carve_port, floor=fu[q], shared=su[q], hdrm=hu[q], total=st,
                charged=int(bench.dut.ad_charged.value))


def expect_counts(bench, port_index, q, what, **want):
    got = carve_counts(bench, port_index, q)
    diff = {k: (got[k], v) for k, v in want.items() if got[k] != v}
    if diff:
        raise CheckError(f'{what}: counters differ (got, expected): {diff}')


async def qp_occupancy(bench):
    bench.qp_read(CARVE_QPN & 0xFFF)
    await bench.drain()
    return bench.responses[-1] >> 35 & 0x7FFF


@cocotb.test()
async def carve_hit_and_miss(dut):
    """A READ response fits the carve exactly, misses by one cell and is counted only with CARVE set."""
    case = Case(dut)
    ports = ports_of(dut)
    port, prio = ports - 1, 2
    q = qid(port, prio)
    carve = [0] * ports
    carve[port] = 10
    bench = await carve_bench(case, SEED + 60, carve, shared_pool=0)
    expect_carve(await carve_verdict(bench, **response(port, prio, 6)), True, True, None, 'carve 6 of 10')
    expect_counts(bench, port, q, 'after 6', carve=6, port=6, floor=0, shared=0, hdrm=0, total=0, charged=6)
    # 6 + 5 > 10 misses and finds no pool
    expect_carve(await carve_verdict(bench, **response(port, prio, 5)), False, False, DR_POOL, 'carve miss')
    if (bench.stats['carve'], bench.stats['carve_miss']) != (1, 1):
        raise CheckError(f'carve events {bench.stats["carve"]}, {bench.stats["carve_miss"]}, expected 1, 1')
    # 6 + 4 = 10 fits exactly, on another queue of the port
    expect_carve(await carve_verdict(bench, **response(port, 5, 4, opcode=READ_FIRST)), True, True, None,
                 'carve filled exactly')
    expect_counts(bench, port, qid(port, 5), 'full', carve=4, port=10, charged=10)
    # other opcodes and other ports are never carved
    expect_carve(await carve_verdict(bench, **response(port, prio, 1, opcode=SEND_ONLY)), False, False, DR_POOL,
                 'a SEND is not carved')
    expect_carve(await carve_verdict(bench, port=port, prio=prio, cells=1, opcode=READ_ONLY), False, False,
                 DR_POOL, 'not RoCEv2')
    if ports > 1:
        misses = bench.stats['carve_miss']
        expect_carve(await carve_verdict(bench, **response(0, prio, 1)), False, False, DR_POOL,
                     'CARVE 0 on port 0')
        if bench.stats['carve_miss'] != misses:
            raise CheckError('a miss was counted on a port whose CARVE is 0')
    if bench.stats['carve_miss'] != 1:
        raise CheckError(f'{bench.stats["carve_miss"]} carve misses, expected 1')
    # with CARVE 0 the READ response is admitted as without the carve, and no miss is counted
    bench = await carve_bench(case, SEED + 61, [0] * ports, shared_pool=100, alpha=[7] * (ports * 8))
    expect_carve(await carve_verdict(bench, **response(port, prio, 3)), True, False, None, 'no carve')
    expect_counts(bench, port, q, 'no carve', carve=0, port=0, shared=3, total=3, charged=3)
    if bench.stats['carve_miss'] != 0:
        raise CheckError('a miss was counted with CARVE 0')
    # drop mode and the cap come before the carve and are not misses
    bench = await carve_bench(case, SEED + 62, carve, shared_pool=0)
    bench.dropmode[q] = 1
    expect_carve(await carve_verdict(bench, **response(port, prio, 1)), False, False, DR_DROPMODE, 'drop mode')
    bench.dropmode[q] = 0
    bench.held = CAP
    expect_carve(await carve_verdict(bench, **response(port, prio, 1)), False, False, DR_CAP, 'cap')
    if bench.stats['carve_miss'] != 0:
        raise CheckError('a miss was counted for a frame dropped before the carve check')


@cocotb.test()
async def carve_skips_qp_limit(dut):
    """A carved frame skips the QP limit, is never forced to mark and leaves the QP occupancy alone."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port = ports - 1
    lossless = [0] * nq
    lossless[qid(port, 4)] = 1
    carve = [0] * ports
    carve[port] = 100
    for prio in (0, 4):
        bench = await carve_bench(case, SEED + 63 + prio, carve, qp_limit=5, lossless=lossless, shared_pool=0)
        events = len(bench.dut_events)
        expect_carve(await carve_verdict(bench, **response(port, prio, 20, ecn=ECT0)), True, True, None,
                     f'prio {prio}: carved over the QP limit')
        if bench.dut_decisions[-1]['mark'] != 0:
            raise CheckError(f'prio {prio}: a carved frame was marked for its QP limit')
        if any(ev[port][EV_QPLIMIT] for ev in bench.dut_events[events:]):
            raise CheckError(f'prio {prio}: QP_LIMIT_MARK was counted for a carved frame')
        if bench.dut_decisions[-1]['qpchg'] != 0:
            raise CheckError(f'prio {prio}: a carved decision says the QP was charged')
        if await qp_occupancy(bench) != 0:
            raise CheckError(f'prio {prio}: the QP occupancy was charged for a carved frame')


@cocotb.test()
async def carve_lowered(dut):
    """CARVE lowered below its use: every READ response misses until the use drains below it."""
    case = Case(dut)
    ports = ports_of(dut)
    port, prio = 0, 6
    q = qid(port, prio)
    carve = [0] * ports
    carve[port] = 20
    bench = await carve_bench(case, SEED + 70, carve, shared_pool=0)
    expect_carve(await carve_verdict(bench, **response(port, prio, 15)), True, True, None, 'carve 15 of 20')
    new = Config(ports=ports, carve=list(carve), shared_pool=0)
    new.carve[port] = 10
    bench.commit(new, bench.cycle + 1)
    await bench.run(4)
    expect_carve(await carve_verdict(bench, **response(port, prio, 1)), False, False, DR_POOL, 'above CARVE')
    expect_counts(bench, port, q, 'lowered', carve=15, port=15)
    # six carved cells leave in one cycle, a single cell and a counted release of five
    start = bench.cycle + 1
    bench.release_plan = lambda b: [(q, True), (q, 5, True)] if b.cycle == start else []
    await bench.run(5)
    bench.release_plan = None
    expect_counts(bench, port, q, 'drained to 9', carve=9, port=9, charged=9)
    expect_carve(await carve_verdict(bench, **response(port, prio, 1)), True, True, None, '9 + 1 fits 10')
    expect_carve(await carve_verdict(bench, **response(port, prio, 1)), False, False, DR_POOL, '10 + 1 misses')
    if bench.stats['carve_miss'] != 2:
        raise CheckError(f'{bench.stats["carve_miss"]} misses, expected 2')


@cocotb.test()
async def carve_release(dut):
    """Carved releases of single cells and counted ones, beside plain releases of the same queue."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 1
    q = qid(port, prio)
    floor = [0] * nq
    floor[q] = 4
    carve = [0] * ports
    carve[port] = 300
    bench = await carve_bench(case, SEED + 71, carve, floor=floor, shared_pool=100, alpha=[7] * nq)
    expect_carve(await carve_verdict(bench, port=port, prio=prio, cells=6), True, False, None, 'floor 4, shared 2')
    expect_carve(await carve_verdict(bench, **response(port, prio, 40)), True, True, None, 'carve 40')
    expect_counts(bench, port, q, 'start', carve=40, port=40, floor=4, shared=2, total=2, charged=46)

    async def plan(pair, what, **want):
        await bench.clear_of_slots()
        start = bench.cycle
        bench.release_plan = lambda b: pair if b.cycle == start else []
        await bench.run(4)
        bench.release_plan = None
        expect_counts(bench, port, q, what, **want)

    await plan([(q, True)], 'one carved cell', carve=39, port=39, floor=4, shared=2, charged=45)
    await plan([None, (q, 9, True)], 'nine carved cells counted', carve=30, port=30, shared=2, charged=36)
    await plan([(q, True), (q, 10, True)], 'both carved', carve=19, port=19, shared=2, charged=25)
    await plan([q, (q, 10, True)], 'plain single, carved counted', carve=9, port=9, shared=1, charged=14)
    await plan([(q, True), (q, 2)], 'carved single, plain counted', carve=8, port=8, floor=3, shared=0,
               charged=11)
    # the rollback of a failed carved frame: the whole charge back in one counted release and no uncharge
    occ = await qp_occupancy(bench)
    await plan([None, (q, 8, True)], 'rollback of the carve', carve=0, port=0, floor=3, charged=3)
    if await qp_occupancy(bench) != occ:
        raise CheckError('the QP occupancy moved with a carved rollback')
    if bench.stats['unch_mismatch'] != 0:
        raise CheckError('an uncharge was counted for a carved rollback')


async def pair_run(case, seed, first, second, same_queue, lossless, xoff, cells=5):
    """Two frames of one port back to back, each a READ response or not, checked cycle by cycle.

    The READ responses are of the given cells, into a carve of 12 that holds 2.
    """
    ports = ports_of(case.dut)
    nq = ports * 8
    port = ports - 1
    prios = (3, 3) if same_queue else (3, 6)
    ll = [0] * nq
    if lossless:
        for p in prios:
            ll[qid(port, p)] = 1
    floor = [0] * nq
    floor[qid(port, 3)] = 2
    headroom = [0] * ports
    headroom[port] = 30
    carve = [0] * ports
    carve[port] = 12
    bench = await carve_bench(case, seed, carve, lossless=ll, floor=floor, headroom=headroom, shared_pool=40,
                              alpha=[7] * nq)
    # a first charge leaves room for one carved frame of 7 but not two
    expect_carve(await carve_verdict(bench, **response(port, prios[0], 2)), True, True, None, 'carve 2')
    expect_carve(await carve_verdict(bench, port=port, prio=prios[0], cells=1), True, False, None, 'floor 1')
    for p in prios:
        bench.xoff[qid(port, p)] = int(xoff)
    await bench.clear_of_slots()
    for p, carved in zip(prios, (first, second)):
        if carved:
            bench.send_header(bench.header(**response(port, p, cells)))
        else:
            bench.send_header(bench.header(port=port, prio=p, cells=4, ecn=ECT0))
    await bench.drain()
    return bench, [d['carve'] for d in bench.dut_decisions[-2:]]


@cocotb.test()
async def carve_back_to_back(dut):
    """Carved and ordinary frames of one queue and of one port back to back, in every order."""
    case = Case(dut)
    seed = SEED + 80
    runs = 0
    for same_queue in (True, False):
        for lossless, xoff in ((False, False), (True, False), (True, True)):
            for first in (True, False):
                for second in (True, False):
                    bench, got = await pair_run(case, seed, first, second, same_queue, lossless, xoff)
                    seed += 1
                    runs += 1
                    if got != [int(first), int(second)]:
                        raise CheckError(f'carved bits {got}, expected {[int(first), int(second)]}')
                    if xoff and not (first and second) and bench.stats['hdrm'] == 0:
                        raise CheckError('the ordinary frame in XOFF did not go to headroom')
    # two READ responses of 6 after 2: the second finds 8 of 12 used and misses
    port = ports_of(dut) - 1
    for same_queue in (True, False):
        bench, got = await pair_run(case, seed, True, True, same_queue, False, False, cells=6)
        seed += 1
        if got != [1, 0]:
            raise CheckError(f'two READ responses of 6 back to back: carved bits {got}, expected [1, 0]')
        if int(bench.dut.u_admit.u_queue.g_carve[port].carve_used.value) != 8:
            raise CheckError('the second READ response of 6 was charged to the carve')
    dut._log.info(f'{runs} pairs checked against the model')


@cocotb.test()
async def carve_depth(dut):
    """The enqueue depth counts carved cells, while the PFC occupancy leaves them out."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    port, prio = ports - 1, 7
    q = qid(port, prio)
    carve = [0] * ports
    carve[port] = 100
    floor = [0] * nq
    floor[q] = 50
    bench = await carve_bench(case, SEED + 90, carve, floor=floor, shared_pool=0)
    await bench.clear_of_slots()
    run = [(True, 5), (False, 3), (True, 7), (False, 2)]
    for carved, cells in run:
        if carved:
            bench.send_header(bench.header(**response(port, prio, cells)))
        else:
            bench.send_header(bench.header(port=port, prio=prio, cells=cells))
    await bench.drain()
    want = [0, 5, 8, 15]
    if depths(bench, len(run)) != want:
        raise CheckError(f'depths {depths(bench, len(run))}, expected {want}')
    occ = field_list(int(bench.dut.ad_pp_occ.value), 15, nq)[q]
    occ_all = field_list(int(bench.dut.ad_pp_occ_all.value), 15, nq)[q]
    if (occ, occ_all) != (5, 17):
        raise CheckError(f'PFC and whole occupancy {(occ, occ_all)}, expected {(5, 17)}')


@cocotb.test()
async def carve_random(dut):
    """Random READ responses and other frames, with plain and carved releases, every counter checked each cycle."""
    ports = ports_of(dut)
    rng = random.Random(SEED + 100)
    clock = True
    for round_ in range(4):
        cfg = random_config(rng, ports, roomy=False)
        cfg.carve = [rng.choice([6, 30, 200]) if p == round_ % ports else rng.choice([0, 6, 30, 200])
                     for p in range(ports)]
        bench = AdmissionBench(dut, cfg, SEED + 110 + round_, max_cycles=20000)
        bench.check_internal = True
        await bench.start(clock=clock)
        clock = False
        tags = [5, 6]
        for idx, tag in enumerate(tags):
            bench.qp_write(200 + idx, 1, tag, limit=rng.choice([0, 4, 40]))
        await bench.drain()
        bench.release_plan = random_releases(0.4, counted=0.3)

        def traffic(b):
            if not b.he_queue and b.rng.random() < 0.7:
                idx = b.rng.randrange(2)
                roce = b.rng.random() < 0.7
                opcode = b.rng.choice([READ_ONLY, READ_FIRST, 0x0E, 0x0F, SEND_ONLY, 0x11])
                b.send_header(b.header(port=b.rng.randrange(ports), prio=b.rng.randrange(8), roce=int(roce),
                                       qpn=(tags[idx] << 12) | (200 + idx), opcode=opcode,
                                       cells=b.rng.choice([1, 1, 2, 5, 20]), ecn=b.rng.randrange(4)))
            if b.rng.random() < 0.03:
                b.xoff[b.rng.randrange(b.nq)] ^= 1
            if b.rng.random() < 0.01:
                b.held = b.rng.choice([0, 0, CAP - 100, CAP - 10])

        await bench.run(6000, driver=traffic)
        bench.release_plan = None
        await bench.drain()
        dut._log.info(f'round {round_}: {bench.stats}')
        if bench.stats['carve'] == 0 or bench.stats['carve_miss'] == 0:
            raise CheckError(f'round {round_} reached too few carve cases: {bench.stats}')
