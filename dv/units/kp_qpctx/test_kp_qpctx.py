"""QP context tests: every operation kind on shared and separate entries."""

import random

import cocotb

from adm_bench import AdmissionBench, CheckError, random_config, random_releases
from adm_model import CE, ECT0, ECT1, QE, Config, unpack

SEED = 20261


def ports_of(dut):
    return int(dut.NUM_PORTS.value)


class Traffic:
    """Random operations on a few QP indices, so that most meet in flight."""

    def __init__(self, bench, indices, tags, he_prob=0.6, side_prob=0.25, reg_prob=0.02):
        self.bench = bench
        self.indices = indices
        self.tags = tags
        self.he_prob = he_prob
        self.side_prob = side_prob
        self.reg_prob = reg_prob
        self.owed = {}

    def qpn(self):
        rng = self.bench.rng
        return (rng.choice(self.tags) << 12) | rng.choice(self.indices)

    def __call__(self, bench):
        rng = bench.rng
        # credits owed for admitted packets
        for he, res in bench.decisions:
            if res['admit'] and res['known']:
                key = (he['qpn'], res['gen'])
                self.owed[key] = self.owed.get(key, 0) + he['cells']
        bench.decisions.clear()

        if not bench.he_queue and rng.random() < self.he_prob:
            roce = rng.random() < 0.85
            he = bench.header(port=rng.randrange(bench.ports), prio=rng.randrange(8), roce=int(roce),
                              qpn=self.qpn(), ecn=rng.choice([0, ECT0, ECT1, CE]),
                              cells=rng.choice([1, 1, 2, 3, 17, 144]),
                              ipv=rng.choice([1, 2]), l3off=rng.choice([14, 18, 22]))
            bench.send_header(he)
        if not bench.unch_queue and rng.random() < self.side_prob / 3:
            if self.owed and rng.random() < 0.7:
                (qpn, gen), cells = rng.choice(sorted(self.owed.items()))
                take = min(cells, rng.choice([1, 2, 17, 200]))
            else:
                qpn, gen, take = self.qpn(), rng.randrange(16), rng.randrange(1, 256)
            bench.unch_queue.append(dict(qpn=qpn, gen=gen, cells=take))
        if not bench.cr_queue and rng.random() < self.side_prob:
            if self.owed and rng.random() < 0.8:
                (qpn, gen), cells = rng.choice(sorted(self.owed.items()))
                take = rng.choice([1, cells, cells + 3, rng.randrange(1, cells + 1)])
                self.owed[(qpn, gen)] = max(cells - take, 0)
                if self.owed[(qpn, gen)] == 0:
                    del self.owed[(qpn, gen)]
            else:
                qpn, gen, take = self.qpn(), rng.randrange(16), rng.randrange(0, 1 << 16)
            bench.cr_queue.append(dict(qpn=qpn, gen=gen, cells=take, junk=rng.randrange(16)))
        if not bench.reg_queue and rng.random() < self.reg_prob:
            idx = rng.choice(self.indices)
            pick = rng.random()
            if pick < 0.4:
                bench.qp_read(idx)
            elif pick < 0.6:
                bench.qp_write(idx, 0, rng.choice(self.tags))
            else:
                bench.qp_write(idx, 1, rng.choice(self.tags), ovr_en=rng.randrange(2),
                               ovr_prio=rng.randrange(8), limit=rng.choice([0, 0, 5, 40, 300]))
        if rng.random() < 0.01:
            bench.now += 1
        if rng.random() < 0.02:
            bench.held = rng.choice([0, 0, 0, 10, 15000, 16000])
        if rng.random() < 0.02:
            q = rng.randrange(bench.nq)
            bench.xoff[q] ^= 1
        if rng.random() < 0.002:
            q = rng.randrange(bench.nq)
            bench.dropmode[q] = 1
        elif rng.random() < 0.01:
            bench.dropmode = [0] * bench.nq


async def setup(dut, seed, cfg=None, max_cycles=200000):
    ports = ports_of(dut)
    bench = AdmissionBench(dut, cfg or Config(ports=ports, shared_pool=2000), seed, max_cycles)
    await bench.start()
    return bench


async def install(bench, idx, tag, **kw):
    bench.qp_write(idx, 1, tag, **kw)
    await bench.drain()


async def read_entry(bench, idx):
    bench.qp_read(idx)
    before = len(bench.responses)
    await bench.drain()
    assert len(bench.responses) == before + 1
    return unpack(QE, bench.responses[-1])


@cocotb.test()
async def back_to_back_charges(dut):
    """Frames of one QP at distances of one to four cycles lose no charge."""
    bench = await setup(dut, SEED)
    await install(bench, 9, 3)
    total = 0
    for gap in (1, 2, 3, 4):
        for _ in range(12):
            bench.send_header(bench.header(roce=1, qpn=(3 << 12) | 9, cells=1))
            total += 1
            await bench.run(gap)
        await bench.drain()
        entry = await read_entry(bench, 9)
        if entry['occ'] != total:
            raise CheckError(f'gap {gap}: occupancy {entry["occ"]}, expected {total}')
    # credits right behind charges
    for gap in (1, 2, 3, 4):
        bench.send_header(bench.header(roce=1, qpn=(3 << 12) | 9, cells=2))
        await bench.run(gap)
        bench.cr_queue.append(dict(qpn=(3 << 12) | 9, gen=1, cells=1, junk=0))
        total += 1
        await bench.drain()
    entry = await read_entry(bench, 9)
    if entry['occ'] != total:
        raise CheckError(f'occupancy {entry["occ"]} after credits, expected {total}')


@cocotb.test()
async def remove_and_reinstall(dut):
    """Removal and reinstall with operations in flight, and the generation rules."""
    bench = await setup(dut, SEED + 1)
    qpn = (7 << 12) | 33
    await install(bench, 33, 7, limit=100)
    for _ in range(4):
        bench.send_header(bench.header(roce=1, qpn=qpn, cells=3))
        await bench.run(1)
    # remove while the charges are in flight, then reinstall the same tag
    bench.qp_write(33, 0, 7)
    bench.qp_write(33, 1, 7, limit=100)
    for _ in range(4):
        bench.send_header(bench.header(roce=1, qpn=qpn, cells=3))
        await bench.run(2)
    await bench.drain()
    entry = await read_entry(bench, 33)
    if entry['gen'] != 2 or entry['valid'] != 1:
        raise CheckError(f'reinstall gave {entry}')
    old_gen_charge = entry['occ']
    # the old generation's credit and rollback must not touch the new QP
    bench.cr_queue.append(dict(qpn=qpn, gen=1, cells=5, junk=0))
    bench.unch_queue.append(dict(qpn=qpn, gen=1, cells=5))
    await bench.drain()
    entry = await read_entry(bench, 33)
    if entry['occ'] != old_gen_charge:
        raise CheckError('an old-generation return changed the new QP')
    if bench.stats['gen_mismatch'] != 1 or bench.stats['unch_mismatch'] != 1:
        raise CheckError(f'mismatch events {bench.stats}')
    # unknown QP credit, tag change, underflow
    bench.cr_queue.append(dict(qpn=(8 << 12) | 33, gen=2, cells=1, junk=0))
    bench.cr_queue.append(dict(qpn=qpn, gen=2, cells=old_gen_charge + 10, junk=0))
    await bench.drain()
    if bench.stats['unknown'] != 1 or bench.stats['underflow'] != 1:
        raise CheckError(f'credit events {bench.stats}')
    entry = await read_entry(bench, 33)
    if entry['occ'] != 0:
        raise CheckError('underflow did not clamp at zero')
    bench.qp_write(33, 1, 8)
    await bench.drain()
    entry = await read_entry(bench, 33)
    if entry['gen'] != 3 or entry['tag'] != 8:
        raise CheckError(f'tag change gave {entry}')


@cocotb.test()
async def random_operations(dut):
    """Random operations of every kind, mostly on three shared entries."""
    ports = ports_of(dut)
    for round_ in range(3):
        seed = SEED + 10 + round_
        cfg = random_config(random.Random(seed), ports)
        bench = AdmissionBench(dut, cfg, seed, max_cycles=60000)
        await bench.start(clock=(round_ == 0))
        for idx in (5, 6, 7):
            for tag in (1,):
                bench.qp_write(idx, 1, tag, limit=bench.rng.choice([0, 30]))
        await bench.drain()
        traffic = Traffic(bench, indices=[5, 6, 7, 4095], tags=[1, 2])
        bench.release_plan = random_releases(0.3)
        bench.cnp_ready_prob = (1.0, 0.2, 0.05)[round_]
        await bench.run(15000, driver=traffic)
        bench.release_plan = None
        await bench.drain()
        dut._log.info(f'round {round_}: {bench.stats}')
        s = bench.stats
        for name in ('admit', 'unknown', 'gen_mismatch', 'underflow', 'unch_mismatch', 'reads'):
            if s[name] == 0:
                raise CheckError(f'round {round_}: no {name} case was reached')


@cocotb.test()
async def sweep_clears_recent(dut):
    """The ageing sweep clears the recent flag before the 13-bit time wraps."""
    ports = ports_of(dut)
    cfg = Config(ports=ports, shared_pool=100, cnp_interval=50)
    bench = AdmissionBench(dut, cfg, SEED + 3, max_cycles=300000)
    await bench.start()
    qpn = (1 << 12) | 77
    await install(bench, 77, 1)
    bench.now = 1000
    bench.send_header(bench.header(roce=1, qpn=qpn, ecn=CE))
    await bench.drain()
    if bench.stats['cnp'] != 1:
        raise CheckError('first CE frame made no CNP request')
    bench.now = 1010
    bench.send_header(bench.header(roce=1, qpn=qpn, ecn=CE))
    await bench.drain()
    if bench.stats['cnp'] != 1:
        raise CheckError('CNP requested inside the interval')
    # let a whole sweep pass after the interval, then wrap the time
    bench.now = 1100
    await bench.run(70000)
    entry = await read_entry(bench, 77)
    if entry['recent'] != 0:
        raise CheckError('the sweep did not clear the recent flag')
    bench.model.qp[77].recent = 0
    bench.now = 1000 + 8192 + 5
    bench.send_header(bench.header(roce=1, qpn=qpn, ecn=CE))
    await bench.drain()
    if bench.stats['cnp'] != 2:
        raise CheckError('CNP suppressed after the time wrapped')


@cocotb.test()
async def release_rollback_and_charge_meet(dut):
    """A counted release, a rollback and a charge of one queue and QP meet in flight."""
    ports = ports_of(dut)
    port, prio = ports - 1, 3
    q = port * 8 + prio
    cfg = Config(ports=ports, shared_pool=500)
    bench = AdmissionBench(dut, cfg, SEED + 4, max_cycles=20000)
    bench.check_internal = True
    await bench.start()
    qpn = (6 << 12) | 200
    await install(bench, 200, 6)
    occ = 0
    queued = 0
    for gap in (0, 1, 2, 3):
        bench.send_header(bench.header(port=port, prio=prio, roce=1, qpn=qpn, cells=40))
        await bench.drain()
        occ += 40
        queued += 40
        # the header charges in stage 2 two cycles after it is sent; the
        # counted release is registered on entry, so it is sent one cycle
        # earlier to reach the counters in that same cycle
        await bench.clear_of_slots()
        start = bench.cycle
        bench.release_plan = lambda b, s=start: [q, (q, 25)] if b.cycle == s + 1 else []
        bench.send_header(bench.header(port=port, prio=prio, roce=1, qpn=qpn, cells=9))
        if gap:
            await bench.run(gap)
        bench.unch_queue.append(dict(qpn=qpn, gen=1, cells=30))
        await bench.drain()
        bench.release_plan = None
        occ += 9 - 30
        queued += 9 - 26
        entry = await read_entry(bench, 200)
        if entry['occ'] != occ:
            raise CheckError(f'gap {gap}: QP occupancy {entry["occ"]}, expected {occ}')
        got = int(bench.read_pools()[1][q])
        if got != queued:
            raise CheckError(f'gap {gap}: shared cells of the queue {got}, expected {queued}')


class Flood:
    """A header event every cycle, with rollbacks, credits and register commands always waiting.

    With a rate of (n, d), n header events are sent in every d cycles. With rollback_per_event, a rollback is queued
    with every header event instead of one always waiting, as when every frame fails its checks.
    """

    def __init__(self, bench, qpn, period=1, rate=None, rollback_per_event=False):
        self.qpn = qpn
        self.rate = rate or (1, period)
        self.rollback_per_event = rollback_per_event

    def __call__(self, bench):
        rng = bench.rng
        count, cycles = self.rate
        if (bench.cycle + 1) * count // cycles != bench.cycle * count // cycles:
            bench.send_header(bench.header(port=rng.randrange(bench.ports), prio=rng.randrange(8),
                                           roce=1, qpn=self.qpn, cells=1))
            if self.rollback_per_event:
                bench.unch_queue.append(dict(qpn=self.qpn, gen=1, cells=1))
        if not bench.unch_queue and not self.rollback_per_event:
            bench.unch_queue.append(dict(qpn=self.qpn, gen=1, cells=1))
        if not bench.cr_queue:
            bench.cr_queue.append(dict(qpn=self.qpn, gen=1, cells=1, junk=0))
        if not bench.reg_queue:
            bench.qp_read(rng.randrange(4096))


@cocotb.test()
async def header_every_cycle(dut):
    """Every waiting kind is served within 64 cycles and overrun drops are rolled back."""
    ports = ports_of(dut)
    bench = AdmissionBench(dut, Config(ports=ports, shared_pool=20000), SEED + 5, max_cycles=40000)
    await bench.start()
    qpn = (2 << 12) | 11
    await install(bench, 11, 2)
    # the bench checks the service bounds and the order of decisions each cycle
    await bench.run(6000, driver=Flood(bench, qpn))
    await bench.drain()
    s = bench.stats
    dut._log.info(f'flood: {s}')
    drops = [d for d in bench.dut_decisions if d['admit'] == 0]
    if s['overrun'] == 0 or len(drops) != s['overrun']:
        raise CheckError(f'{s["overrun"]} overrun drops, {len(drops)} drop decisions')
    # with one header event a cycle, one slot in 16 is reserved for the side kinds, and a rollback always
    # waits, so header events take every second of the other 15
    if not 6000 * 8 // 16 - 8 <= s['overrun'] <= 6000 * 9 // 16 + 8:
        raise CheckError(f'{s["overrun"]} overrun drops in 6000 cycles')
    if s['rollback_turns'] == 0:
        raise CheckError('no rollback took its turn ahead of a waiting header event')
    if s['hdr'] + s['overrun'] != 6000:
        raise CheckError(f'header events lost: {s}')


class TwoPortFlood(Flood):
    """The flood with header events of the first or last port, drawn at random."""

    def __call__(self, bench):
        super().__call__(bench)
        if bench.he_queue:
            bench.he_queue[-1]['port'] = bench.rng.randrange(2) * (bench.ports - 1)


@cocotb.test()
async def overrun_counted_by_port(dut):
    """Overrun drops from two ports are charged to their own port and add up to the global event."""
    ports = ports_of(dut)
    bench = AdmissionBench(dut, Config(ports=ports, shared_pool=20000), SEED + 8, max_cycles=20000)
    await bench.start()
    qpn = (2 << 12) | 13
    await install(bench, 13, 2)
    await bench.run(3000, driver=TwoPortFlood(bench, qpn))
    await bench.drain()
    expected = bench.stats['overrun_port']
    dut._log.info(f'overrun drops by port {bench.dut_overruns}, expected {expected}, '
                  f'global {bench.dut_overrun_total}')
    # in KP1 both halves of the flood are port 0
    used = sorted({0, ports - 1})
    if any(expected[port] == 0 for port in used):
        raise CheckError(f'the flood overran no header event of some port: {expected}')
    if bench.dut_overruns != expected:
        raise CheckError(f'overrun events by port {bench.dut_overruns}, expected {expected}')
    if sum(bench.dut_overruns) != bench.dut_overrun_total or bench.dut_overrun_total != bench.stats['overrun']:
        raise CheckError(f'overrun events by port {bench.dut_overruns}, global {bench.dut_overrun_total}, '
                         f'{bench.stats["overrun"]} drops')


@cocotb.test()
async def line_rate_never_overruns(dut):
    """Header events a little above the KP1 rate of 64-byte frames at 100 Gb/s (9 in 20 cycles), every one
    followed by a rollback as if every frame failed, with credits and register commands always waiting, never fill
    the queue."""
    ports = ports_of(dut)
    bench = AdmissionBench(dut, Config(ports=ports, shared_pool=20000), SEED + 6, max_cycles=20000)
    await bench.start()
    qpn = (2 << 12) | 12
    await install(bench, 12, 2)
    await bench.run(4000, driver=Flood(bench, qpn, rate=(9, 20), rollback_per_event=True))
    await bench.drain()
    if bench.stats['overrun'] != 0:
        raise CheckError(f'{bench.stats["overrun"]} overrun drops at 9 events in 20 cycles')


@cocotb.test()
async def sweep_covers_every_entry(dut):
    """Under a header event every cycle the sweep clears every entry within 262,144 cycles."""
    ports = ports_of(dut)
    cfg = Config(ports=ports, shared_pool=30000, cnp_interval=1)
    bench = AdmissionBench(dut, cfg, SEED + 7, max_cycles=300000)
    await bench.start()
    entries = (0, 1, 2047, 4094, 4095)
    for idx in entries:
        await install(bench, idx, 1)
    bench.now = 10
    for idx in entries:
        bench.send_header(bench.header(roce=1, qpn=(1 << 12) | idx, ecn=CE))
    await bench.drain()
    if bench.stats['cnp'] != len(entries):
        raise CheckError(f'{bench.stats["cnp"]} CNP requests, expected {len(entries)}')
    bench.now = 20
    start = bench.cycle
    # unknown QPs, so the flood changes no entry
    await bench.run(262144, driver=Flood(bench, (9 << 12) | 3000))
    swept = len([t for t in bench.sweeps if t >= start])
    if swept < 4096:
        raise CheckError(f'{swept} sweep operations in 262,144 cycles')
    await bench.drain()
    for idx in entries:
        entry = await read_entry(bench, idx)
        if entry['recent'] != 0:
            raise CheckError(f'entry {idx} still recent after 262,144 cycles')
