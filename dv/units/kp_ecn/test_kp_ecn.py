"""ECN marking and CNP requests, bit for bit against the LFSR and the judgement."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'kp_qpctx'))

from adm_bench import AdmissionBench, CheckError, random_config, random_releases  # noqa: E402
from adm_model import CE, CNT_MAX, ECT0, ECT1, QE, Config, unpack  # noqa: E402

SEED = 777


def ports_of(dut):
    return int(dut.NUM_PORTS.value)


def lfsr_draws(port, count):
    state = 0xACE1 ^ port
    out = []
    for _ in range(count):
        out.append(state)
        state = (state >> 1) ^ (0xB400 if state & 1 else 0)
    return out


class Case:
    def __init__(self, dut):
        self.dut = dut
        self.clock = True

    async def bench(self, seed, max_cycles=60000, **kw):
        cfg = Config(ports=ports_of(self.dut), **kw)
        bench = AdmissionBench(self.dut, cfg, seed, max_cycles=max_cycles)
        await bench.start(clock=self.clock)
        self.clock = False
        return bench


@cocotb.test()
async def lfsr_sequence(dut):
    """Each port's draws follow its own LFSR, stepped by admitted ECT frames only."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    # min 0 and slope 16: a frame is marked when 16 times the depth exceeds the draw
    bench = await case.bench(SEED, shared_pool=CNT_MAX, alpha=[7] * nq, ecn_min=[0] * nq,
                             ecn_max=[CNT_MAX] * nq, ecn_slope=[16] * nq)
    expected = []
    depth = [0] * nq
    drawn = [0] * ports
    draws = [lfsr_draws(p, 400) for p in range(ports)]
    rng = bench.rng
    for _ in range(300):
        port = rng.randrange(ports)
        prio = rng.randrange(8)
        q = port * 8 + prio
        ecn = rng.choice([0, ECT0, ECT1, CE])
        cells = rng.choice([1, 40, 144])
        bench.send_header(bench.header(port=port, prio=prio, ecn=ecn, cells=cells))
        mark = 0
        if ecn in (ECT0, ECT1):
            mark = int(depth[q] * 16 > draws[port][drawn[port]])
            drawn[port] += 1
        expected.append(mark)
        depth[q] += cells
        await bench.run(rng.choice([1, 1, 2, 5]))
        if sum(depth) > 15000:
            await bench.drain()
            for q2 in range(nq):
                while depth[q2]:
                    n = min(depth[q2], 2)
                    bench.release_plan = lambda b, q2=q2, n=n: [q2] * n
                    await bench.run(1)
                    bench.release_plan = None
                    depth[q2] -= n
    await bench.drain()
    got = [d['mark'] for d in bench.dut_decisions]
    if got != expected:
        first = next(i for i, (a, b) in enumerate(zip(got, expected)) if a != b)
        raise CheckError(f'mark {first}: got {got[first]}, expected {expected[first]}')
    if sum(expected) in (0, len(expected)):
        raise CheckError('the marks did not vary')


@cocotb.test()
async def judgement_edges(dut):
    """Depth at min, between, at max and above max, for queue and QP."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    ecn_min = [CNT_MAX] * nq
    ecn_max = [CNT_MAX] * nq
    slope = [0] * nq
    ecn_min[3], ecn_max[3], slope[3] = 10, 20, 0xFFFF
    bench = await case.bench(SEED + 1, shared_pool=CNT_MAX, alpha=[7] * nq, ecn_min=ecn_min,
                             ecn_max=ecn_max, ecn_slope=slope, qp_ecn_min=5, qp_ecn_max=8,
                             qp_ecn_slope=0)
    draws = lfsr_draws(0, 100)
    used = 0
    # queue depth before each frame: 0, 10 (= min), 11, 20 (= max), 21
    plan = [(10, 0), (1, 0), (9, 0), (1, 1), (1, 1)]
    marks = []
    for cells, _ in plan:
        bench.send_header(bench.header(prio=3, ecn=ECT0, cells=cells))
        await bench.drain()
        marks.append(bench.dut_decisions[-1]['mark'])
        used += 1
    # depth 0 < min: no mark. depth 10: (0 * slope) > draw is false.
    # depth 11: 65535 > draw. depth 20: 10 * 65535 > draw. depth 21 > max.
    want = [0, 0, int(65535 > draws[2]), 1, 1]
    if marks != want:
        raise CheckError(f'queue judgement {marks}, expected {want}')
    # QP judgement with slope 0: marks only above max, on the occupancy before the charge
    bench.qp_write(50, 1, 9)
    await bench.drain()
    qpn = (9 << 12) | 50
    marks = []
    for _ in range(5):
        bench.send_header(bench.header(prio=0, roce=1, qpn=qpn, ecn=ECT1, cells=3))
        await bench.drain()
        marks.append(bench.dut_decisions[-1]['mark'])
    # occupancy before each: 0, 3, 6, 9, 12 against min 5, max 8
    if marks != [0, 0, 0, 1, 1]:
        raise CheckError(f'QP judgement {marks}, expected [0, 0, 0, 1, 1]')
    # an unknown QP is dropped; a non-RoCE frame has no QP judgement
    bench.send_header(bench.header(prio=0, roce=0, ecn=ECT1, cells=3))
    await bench.drain()
    if bench.dut_decisions[-1]['mark'] != 0:
        raise CheckError('a non-RoCE frame took the QP judgement')


@cocotb.test()
async def product_equal_to_draw(dut):
    """A product equal to the draw does not mark, one above it does."""
    case = Case(dut)
    ports = ports_of(dut)
    nq = ports * 8
    draws = lfsr_draws(0, 8)
    ecn_min = [CNT_MAX] * nq
    ecn_max = [CNT_MAX] * nq
    slope = [0] * nq
    ecn_min[6], slope[6] = 1, draws[1]
    ecn_min[5], slope[5] = 1, draws[3] + 1
    bench = await case.bench(SEED + 4, shared_pool=CNT_MAX, alpha=[7] * nq, ecn_min=ecn_min,
                             ecn_max=ecn_max, ecn_slope=slope)
    marks = []
    for prio, cells in ((6, 2), (6, 1), (5, 2), (5, 1)):
        bench.send_header(bench.header(prio=prio, ecn=ECT1, cells=cells))
        await bench.drain()
        marks.append(bench.dut_decisions[-1]['mark'])
    # depth 0 is below min; depth 2 gives (2 - 1) * slope, equal to the draw, then one above
    if marks != [0, 0, 0, 1]:
        raise CheckError(f'marks {marks}, expected [0, 0, 0, 1]')


@cocotb.test()
async def cnp_interval_and_fifo(dut):
    """CNP at the exact interval, FIFO full drops and leaves the entry unchanged."""
    case = Case(dut)
    ports = ports_of(dut)
    bench = await case.bench(SEED + 2, shared_pool=1000, cnp_interval=10)
    qpn = (4 << 12) | 200
    bench.qp_write(200, 1, 4)
    await bench.drain()
    port = ports - 1

    async def ce_frame():
        before = bench.stats['cnp'], bench.stats['cnp_drop']
        bench.send_header(bench.header(port=port, roce=1, qpn=qpn, ecn=CE))
        await bench.drain()
        return bench.stats['cnp'] - before[0], bench.stats['cnp_drop'] - before[1]

    bench.now = 100
    if await ce_frame() != (1, 0):
        raise CheckError('first CE frame made no request')
    bench.now = 109
    if await ce_frame() != (0, 0):
        raise CheckError('request one microsecond inside the interval')
    bench.now = 110
    if await ce_frame() != (1, 0):
        raise CheckError('no request at exactly the interval')
    # fill the FIFO: the consumer stalls
    bench.cnp_ready_prob = 0.0
    for k in range(4):
        bench.now += 10
        if await ce_frame() != (1, 0):
            raise CheckError(f'request {k} was not queued')
    bench.now += 10
    if await ce_frame() != (0, 1):
        raise CheckError('full FIFO did not drop the request')
    entry = unpack(QE, (await read(bench, 200)))
    if entry['last'] != bench.now - 10:
        raise CheckError(f'a dropped request changed the entry: {entry}')
    bench.cnp_ready_prob = 1.0
    await bench.run(8)
    if await ce_frame() != (1, 0):
        raise CheckError('no request after the FIFO drained')
    # a frame marked in the queue also requests, a frame without CE or mark does not
    bench.now += 10
    bench.send_header(bench.header(port=port, roce=1, qpn=qpn, ecn=ECT0))
    await bench.drain()
    if bench.stats['cnp'] != 7:
        raise CheckError('unmarked ECT frame made a request')


async def read(bench, idx):
    bench.qp_read(idx)
    await bench.drain()
    return bench.responses[-1]


@cocotb.test()
async def random_marks(dut):
    """Random traffic with releases on several QPs, every mark against the model."""
    ports = ports_of(dut)
    rng = random.Random(SEED + 3)
    clock = True
    for round_ in range(3):
        cfg = random_config(rng, ports)
        cfg.qp_ecn_min = rng.choice([0, 3])
        cfg.qp_ecn_max = cfg.qp_ecn_min + rng.choice([10, 100])
        cfg.qp_ecn_slope = rng.choice([300, 4000])
        bench = AdmissionBench(dut, cfg, SEED + 30 + round_, max_cycles=20000)
        await bench.start(clock=clock)
        clock = False
        for idx in range(4):
            bench.qp_write(idx, 1, idx + 1, limit=rng.choice([0, 50]))
        await bench.drain()
        bench.release_plan = random_releases(0.4)
        bench.cnp_ready_prob = 0.3

        def traffic(b):
            if not b.he_queue and b.rng.random() < 0.8:
                idx = b.rng.randrange(4)
                b.send_header(b.header(port=b.rng.randrange(ports), prio=b.rng.randrange(8),
                                       roce=b.rng.randrange(2), qpn=((idx + 1) << 12) | idx,
                                       cells=b.rng.choice([1, 2, 9]), ecn=b.rng.randrange(4)))
            if b.rng.random() < 0.05:
                b.now += 1

        await bench.run(8000, driver=traffic)
        bench.release_plan = None
        await bench.drain()
        dut._log.info(f'round {round_}: {bench.stats}')
        if bench.stats['mark'] == 0 or bench.stats['cnp'] == 0:
            raise CheckError(f'round {round_} made no mark or no CNP: {bench.stats}')
