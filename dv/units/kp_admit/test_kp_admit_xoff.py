"""XOFF lag against the pool check, with the pause state taken from the PFC unit."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / 'kp_qpctx'))

from adm_bench import AdmissionBench, CheckError, field_list, flat  # noqa: E402
from adm_model import CNT_MAX, PRIOS, Config  # noqa: E402

SEED = 5151
PRIO = 3
OTHER_PRIO = 5
XOFF = 4
XON = 2
HEADROOM = 100
# more than the headroom left after the setup, so such a frame is dropped in XOFF
TOO_BIG = 120
OFFSETS = list(range(-4, 5))


class Through:
    """The harness's ports, and the admission unit's own blocks below it."""

    def __init__(self, top):
        object.__setattr__(self, '_top', top)

    def __getattr__(self, name):
        top = object.__getattribute__(self, '_top')
        try:
            return getattr(top, name)
        except AttributeError:
            return getattr(top.u_admission, name)


class PauseRule:
    """The XOFF state of one queue by the rules of PFC generation.

    A queue enters XOFF in the third cycle after the decision whose charge
    takes its occupancy above FLOOR + XOFF or puts cells in headroom. It
    leaves in the cycle after one in which its counters hold no headroom
    cells and an occupancy below FLOOR + XON and no header event of the queue
    is being decided. An entry in the same cycle as a leave wins. The
    counters and the pipeline are the reference model's.
    """

    def __init__(self, bench, q, floor):
        self.bench = bench
        self.q = q
        self.floor = floor
        self.state = 0
        self.leave_now = False
        self.enter_at = set()
        self.xoff = {}
        self.leave = {}
        self.met = {}
        self.deciding = {}
        self.seen = {}
        self.pending = {}
        self.frames = {}
        self.pools = {}
        self.decisions = {}
        drive = bench.drive_cycle
        sample = bench.sample_and_check

        def drive_hooked():
            self.drive(drive)

        def sample_hooked():
            self.sample(sample)

        bench.drive_cycle = drive_hooked
        bench.sample_and_check = sample_hooked

    def queue_of(self, op):
        if op is None or op.kind != 'hdr':
            return None
        port = op.data['port'] % self.bench.ports
        return port * PRIOS + op.data['prio']

    def drive(self, drive):
        bench, q, c = self.bench, self.q, self.bench.cycle
        self.state = int((self.state and not self.leave_now) or c in self.enter_at)
        bench.xoff[q] = self.state
        model = bench.model
        # before this cycle's sample, pipe[1] is the operation in stage 2
        deciding = self.queue_of(bench.pipe[1]) == q
        met = model.hu[q] == 0 and model.occ[q] < self.floor + XON
        self.leave_now = bool(self.state and met and not deciding)
        self.xoff[c] = self.state
        self.met[c] = met
        self.deciding[c] = deciding
        self.leave[c] = self.leave_now
        drive()

    def sample(self, sample):
        bench, q, c = self.bench, self.q, self.bench.cycle
        dut = bench.dut
        self.seen[c] = field_list(int(dut.pfc_xoff.value), 1, bench.nq)[q]
        self.pending[c] = field_list(int(dut.ad_pp_pending.value), 1, bench.nq)[q]
        port = q // PRIOS
        events = int(dut.u_pfc.pf_ev.value)
        self.frames[c] = ((events >> (2 * port)) & 1, (events >> (2 * port + 1)) & 1)
        fu, su, hu, hpu, st = bench.read_pools()
        self.pools[c] = dict(floor=fu[q], shared=su[q], headroom=hu[q], port=hpu[q // PRIOS], total=st)
        sample()
        op2 = bench.pipe[2]
        if op2 is not None and op2.kind == 'hdr' and op2.result['q'] == q:
            res = op2.result
            self.decisions[op2.data.get('tag')] = (c, res['admit'], res['to_hdrm'], res['r'])
            if res['admit'] and ((res['to_hdrm'] and res['r'] > 0) or bench.model.occ[q] > self.floor + XOFF):
                self.enter_at.add(c + 3)

    def trace(self, start, stop):
        """Rule and design side by side, for a failure message."""
        rows = []
        for c in range(start, stop):
            rows.append(f'  cycle {c}: rule {self.xoff.get(c)} seen {self.seen.get(c)} '
                        f'leave condition {int(bool(self.met.get(c)))} deciding {int(bool(self.deciding.get(c)))} '
                        f'ad_pp_pending {self.pending.get(c)} headroom {self.pools.get(c, {}).get("headroom")}')
        return '\n'.join(rows)


async def setup(dut, seed):
    dut = Through(dut)
    ports = int(dut.NUM_PORTS.value)
    nq = ports * PRIOS
    port = ports - 1
    q = port * PRIOS + PRIO
    lossless = [0] * nq
    lossless[q] = 1
    headroom = [0] * ports
    headroom[port] = HEADROOM
    cfg = Config(ports=ports, lossless=lossless, headroom=headroom, shared_pool=1000, alpha=[7] * nq)
    xoff = [CNT_MAX] * nq
    xon = [CNT_MAX] * nq
    xoff[q] = XOFF
    xon[q] = XON
    dut.cs_xoff.value = flat(xoff, 15)
    dut.cs_xon.value = flat(xon, 15)
    bench = AdmissionBench(dut, cfg, seed, max_cycles=4000)
    bench.check_internal = True
    await bench.start()
    rule = PauseRule(bench, q, cfg.floor[q])
    return bench, rule, port, q


def frame(bench, port, tag, cells, prio=PRIO):
    he = bench.header(port=port, prio=prio, cells=cells)
    he['tag'] = tag
    bench.send_header(he)


def charge_of(rule, tag):
    """Cycle of a frame's decision and the pool it moved: shared or headroom."""
    if tag not in rule.decisions or not rule.decisions[tag][1]:
        raise CheckError(f'frame {tag} was not admitted')
    cycle = rule.decisions[tag][0]
    before, after = rule.pools[cycle], rule.pools[cycle + 1]
    moved = (after['shared'] - before['shared'], after['headroom'] - before['headroom'])
    return cycle, moved


def check_charges(rule, frames, what):
    """Each frame as (tag, cells, decision offset from the first, expected pool).

    The pool is shared or headroom, or the (shared, headroom) change of the
    decision cycle when a release reaches the counters in the same cycle.
    """
    errors = []
    first = rule.decisions[frames[0][0]][0] if frames[0][0] in rule.decisions else None
    for tag, cells, offset, pool in frames:
        cycle, moved = charge_of(rule, tag)
        if first is not None and cycle - first != offset:
            raise CheckError(f'{what}: stimulus timing, frame {tag} decided {cycle - first} cycles '
                             f'after the first, meant {offset}')
        want = pool if isinstance(pool, tuple) else (cells, 0) if pool == 'shared' else (0, cells)
        if moved != want:
            errors.append(f'{what}: frame {tag} of {cells} cells decided in cycle {cycle}, expected '
                          f'charged to {pool} (shared, headroom moved by {want}), seen {moved}, '
                          f'XOFF seen {rule.seen[cycle]} expected {rule.xoff[cycle]}')
    return errors


def check_xoff(rule, start, want, what):
    seen = [rule.seen[start + i] for i in range(len(want))]
    rules = [rule.xoff[start + i] for i in range(len(want))]
    if rules != want:
        raise CheckError(f'{what}: the rule gives XOFF {rules} from cycle {start}, the case means {want}')
    if seen != want:
        return [f'{what}: XOFF from cycle {start} expected {want}, seen {seen}']
    return []


def check_every_cycle(rule, start, stop, what):
    """The design's pause state against the rule in every cycle of a span."""
    for c in range(start, stop):
        if rule.seen[c] != rule.xoff[c]:
            return [f'{what}: XOFF differs from the rule first in cycle {c}\n{rule.trace(max(start, c - 4), c + 5)}']
    return []


def check_no_toggle(rule, start, stop, what):
    """From XOFF at start, at most one leave and no entry, and at most one XON frame."""
    errors = []
    seen = [rule.seen[c] for c in range(start, stop)]
    if seen[0] != 1:
        errors.append(f'{what}: not in XOFF in cycle {start}')
    rises = [start + i for i in range(1, len(seen)) if seen[i] and not seen[i - 1]]
    falls = [start + i for i in range(1, len(seen)) if seen[i - 1] and not seen[i]]
    if rises or len(falls) > 1:
        errors.append(f'{what}: XOFF left in cycles {falls} and entered in cycles {rises}\n'
                      f'{rule.trace(start, stop)}')
    xoff_frames = [c for c in range(start, stop) if rule.frames[c][0]]
    xon_frames = [c for c in range(start, stop) if rule.frames[c][1]]
    if xoff_frames or len(xon_frames) > 1:
        errors.append(f'{what}: PFC frames with an XOFF in cycles {xoff_frames}, XON only in cycles {xon_frames}')
    return errors


async def enter_with_headroom(bench, rule, port, what):
    """XOFF with 5 shared cells and 3 headroom cells, the start of every leave case."""
    await bench.clear_of_slots()
    frame(bench, port, f'{what}-enter', 5)
    await bench.drain()
    frame(bench, port, f'{what}-held', 3)
    await bench.drain()
    pools = rule.pools[bench.cycle - 1]
    if not rule.xoff[bench.cycle - 1] or (pools['shared'], pools['headroom']) != (5, 3):
        raise CheckError(f'{what}: start not in XOFF with shared 5 and headroom 3: {pools}')


async def quiet_window(bench):
    """Wait for a reserved slot to pass, so that the next 12 cycles have none."""
    qpctx = bench.dut.u_qpctx
    while int(qpctx.qc_phase.value) > 1:
        await bench.run(1)


async def leave_with_probe(bench, rule, port, offset, cells, prio, what):
    """A counted release of 7 reaches the counters in cycle L, where it meets the
    leave condition unless the probe was charged first, and a probe frame is
    decided in cycle L + offset. Returns L."""
    await quiet_window(bench)
    # the release reaches the counters two cycles after it is driven, and a
    # header event is decided two cycles after it arrives
    release_cycle = bench.cycle + 4
    probe_cycle = release_cycle + offset
    tag = f'{what}-probe'
    q = rule.q

    def driver(b):
        if b.cycle == probe_cycle:
            frame(b, port, tag, cells, prio)

    bench.release_plan = lambda b: [None, (q, 7)] if b.cycle == release_cycle else []
    await bench.run(max(probe_cycle, release_cycle) - bench.cycle + 1, driver)
    bench.release_plan = None
    await bench.drain()
    leave_cycle = release_cycle + 2
    if prio == PRIO:
        if tag not in rule.decisions:
            raise CheckError(f'{what}: the probe was not decided')
        decided = rule.decisions[tag][0]
        if decided != leave_cycle + offset:
            raise CheckError(f'{what}: stimulus timing, probe decided in cycle {decided}, meant '
                             f'{leave_cycle + offset}')
    return leave_cycle


async def empty_queue(bench, rule):
    """Release every cell of the queue and let the pause state settle."""
    q = rule.q
    cells = bench.model.occ[q]
    if cells:
        release_cycle = bench.cycle
        bench.release_plan = lambda b: [None, (q, cells)] if b.cycle == release_cycle else []
        await bench.run(1)
        bench.release_plan = None
    await bench.run(12)
    if rule.xoff[bench.cycle - 1] or bench.model.occ[q]:
        raise CheckError('the queue is still in XOFF or holds cells after the last release')


async def drain_and_check(bench, rule, start, what, errors):
    """Empty the queue, then check the pause state of every cycle since start."""
    await empty_queue(bench, rule)
    errors = errors + check_every_cycle(rule, start, bench.cycle, what)
    errors += check_no_toggle(rule, start, bench.cycle, what)
    if errors:
        raise CheckError('\n'.join(errors))


@cocotb.test()
async def xoff_entry_lag(dut):
    """A charge that enters XOFF, then frames decided one, two and three cycles later."""
    bench, rule, port, q = await setup(dut, SEED)
    await bench.clear_of_slots()
    # 5 cells take the queue above FLOOR + XOFF = 4
    frame(bench, port, 'enter', 5)
    for tag in ('next1', 'next2', 'next3'):
        frame(bench, port, tag, 1)
    await bench.drain()
    errors = check_charges(rule, [('enter', 5, 0, 'shared'), ('next1', 1, 1, 'shared'),
                                  ('next2', 1, 2, 'shared'), ('next3', 1, 3, 'headroom')], 'entry')
    start = rule.decisions['enter'][0]
    errors += check_xoff(rule, start, [0, 0, 0, 1], 'entry')
    if errors:
        raise CheckError('\n'.join(errors))


@cocotb.test()
@cocotb.parametrize(offset=OFFSETS)
async def leave_around_charge(dut, offset):
    """A one-cell frame of the paused queue decided offset cycles from the cycle L in
    which a release takes its counters to the leave condition.

    Decided before or in cycle L, the frame finds the queue in XOFF and charges
    headroom, and the queue stays in XOFF until the last release. Decided after
    L, it finds the queue out of XOFF from L + 1 and charges the shared pool.
    """
    bench, rule, port, q = await setup(dut, SEED + 10 + offset)
    what = f'offset {offset}'
    await enter_with_headroom(bench, rule, port, what)
    start = bench.cycle
    leave_cycle = await leave_with_probe(bench, rule, port, offset, 1, PRIO, what)
    pool = 'headroom' if offset <= 0 else 'shared'
    if offset == -1:
        # the release of 3 headroom and 4 shared cells lands with the charge
        pool = (-4, -3 + 1)
    errors = check_charges(rule, [(f'{what}-probe', 1, 0, pool)], what)
    want = [1] * 8 if offset <= 0 else [1] + [0] * 7
    errors += check_xoff(rule, leave_cycle, want, what)
    await drain_and_check(bench, rule, start, what, errors)


@cocotb.test()
async def leave_waits_for_dropped_frame(dut):
    """A frame of the paused queue that is dropped in cycle L still holds the leave for that cycle."""
    bench, rule, port, q = await setup(dut, SEED + 2)
    what = 'dropped'
    await enter_with_headroom(bench, rule, port, what)
    start = bench.cycle
    leave_cycle = await leave_with_probe(bench, rule, port, 0, TOO_BIG, PRIO, what)
    if rule.decisions[f'{what}-probe'][1]:
        raise CheckError(f'{what}: the probe of {TOO_BIG} cells was admitted')
    errors = check_xoff(rule, leave_cycle, [1, 1, 0, 0, 0, 0], what)
    await drain_and_check(bench, rule, start, what, errors)


@cocotb.test()
async def leave_ignores_other_queue(dut):
    """A frame of another priority decided in cycle L does not hold the leave."""
    bench, rule, port, q = await setup(dut, SEED + 3)
    what = 'other'
    await enter_with_headroom(bench, rule, port, what)
    start = bench.cycle
    leave_cycle = await leave_with_probe(bench, rule, port, 0, 1, OTHER_PRIO, what)
    decided = rule.bench.decisions
    if not any(data.get('tag') == f'{what}-probe' and data['prio'] == OTHER_PRIO for data, _ in decided):
        raise CheckError(f'{what}: the probe was not decided')
    errors = check_xoff(rule, leave_cycle, [1, 0, 0, 0, 0, 0], what)
    await drain_and_check(bench, rule, start, what, errors)


@cocotb.test()
async def leave_random_traffic(dut):
    """Random frames and releases of the lossless queue, the pause state checked every cycle.

    Out of XOFF every frame passes the shared check, so an entry in the first
    or second cycle after a leave could only come from a charge decided while
    the queue was still in XOFF.
    """
    bench, rule, port, q = await setup(dut, SEED + 4)
    rng = random.Random(SEED + 4)
    start = bench.cycle
    count = [0]

    def driver(b):
        if rng.random() < 0.45:
            count[0] += 1
            frame(b, port, f'random-{count[0]}', rng.choice([1, 1, 1, 2, 3, 5]),
                  PRIO if rng.random() < 0.8 else OTHER_PRIO)

    def releases(b):
        occ = b.model.occ[q] - sum(k for rq, k in b.releases if rq == q)
        single = q if occ > 0 and rng.random() < 0.4 else None
        counted = None
        if occ > 1 and rng.random() < 0.15:
            counted = (q, rng.randint(1, min(occ - 1, 255)))
        return [single, counted]

    bench.release_plan = releases
    await bench.run(3000, driver)
    bench.release_plan = None
    await bench.drain()
    stop = bench.cycle
    errors = check_every_cycle(rule, start, stop, 'random')
    seen = [rule.seen[c] for c in range(start, stop)]
    falls = [start + i for i in range(1, len(seen)) if seen[i - 1] and not seen[i]]
    rises = [start + i for i in range(1, len(seen)) if seen[i] and not seen[i - 1]]
    for fall in falls:
        again = [r for r in rises if fall < r <= fall + 2]
        if again:
            errors.append(f'random: XOFF left in cycle {fall} and entered again in cycle {again[0]}\n'
                          f'{rule.trace(fall - 4, again[0] + 2)}')
    held = sum(1 for c in range(start, stop) if rule.xoff[c] and rule.met[c] and rule.deciding[c])
    dut._log.info('random: %d leaves, %d entries, %d cycles with a leave held by a decision',
                  len(falls), len(rises), held)
    if not falls or not held:
        errors.append(f'random: the traffic gave {len(falls)} leaves and {held} held leaves, '
                      f'so it did not reach the case')
    if errors:
        raise CheckError('\n'.join(errors[:5]))


@cocotb.test()
async def carve_never_pauses(dut):
    """A carved enqueue never enters XOFF, and a carved release never leaves it."""
    bench, rule, port, q = await setup(dut, SEED + 5)
    bench.cfg.carve[port] = 60
    bench.drive_set(bench.cfg, ('stage1',))
    qpn = (9 << 12) | 33
    bench.qp_write(33, 1, 9)
    await bench.drain()
    start = bench.cycle
    he = bench.header(port=port, prio=PRIO, roce=1, qpn=qpn, opcode=0x10, cells=40)
    he['tag'] = 'carved'
    bench.send_header(he)
    await bench.drain()
    await bench.run(6)
    if not rule.decisions['carved'][1] or bench.dut_decisions[-1]['carve'] != 1:
        raise CheckError('the READ response was not carved')
    errors = check_every_cycle(rule, start, bench.cycle, 'carved enqueue')
    if any(rule.seen[c] for c in range(start, bench.cycle)):
        errors.append('a carved enqueue of 40 cells put the queue in XOFF')
    if any(rule.frames[c][0] for c in range(start, bench.cycle)):
        errors.append('a carved enqueue sent a PFC frame')
    # an ordinary frame takes the queue into XOFF, and the carved cells leave without a leave
    frame(bench, port, 'plain', 6)
    await bench.drain()
    await bench.run(4)
    if not rule.seen[bench.cycle - 1]:
        errors.append('the ordinary frame did not take the queue into XOFF')
    span = bench.cycle
    await bench.clear_of_slots()
    begin = bench.cycle
    bench.release_plan = lambda b: [(q, True), (q, 39, True)] if b.cycle == begin else []
    await bench.run(8)
    bench.release_plan = None
    errors += check_every_cycle(rule, span, bench.cycle, 'carved release')
    if not all(rule.seen[c] for c in range(span, bench.cycle)):
        errors.append('a carved release took the queue out of XOFF')
    if errors:
        raise CheckError('\n'.join(errors[:5]))
