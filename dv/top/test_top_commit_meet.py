from collections import deque
from contextlib import contextmanager

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv
from kpenv import CheckError, packets, regs, watchdog
from kpmodel import Meta

QPN = 0x000C31
PRIO = 3
PROBE_PRIO = 5
FILLER_PRIO = 7
TRAIN = 24
# beats of one two-cell frame at a beat every cycle, so the cycles between its decisions
FRAME_BEATS = {1: 2, 4: 5}
OFFSETS = {1: range(8), 4: range(15)}

# The old set drops every frame of the queue. The new set admits the first frame it decides, one cell to the
# floor and one to headroom, and drops the rest. The new floor with the old rest puts that frame's second cell in
# the shared pool and admits the next frame too, and the old floor with the new rest puts both its cells in
# headroom.
OLD = {"FLOOR": 0, "ALPHA": 2, "XOFF": 0x7FFF, "XON": 0, "SHARED_POOL": 1, "HEADROOM": 1}
NEW = {"FLOOR": 1, "ALPHA": 0xC, "XOFF": 2, "XON": 1, "SHARED_POOL": 12, "HEADROOM": 2}
MIXES = {"new floor with the old rest": dict(OLD, FLOOR=NEW["FLOOR"]),
         "old floor with the new rest": dict(NEW, FLOOR=OLD["FLOOR"])}

# After the train the queue is in XOFF, so a frame that fits its floor is still taken only when the headroom cells
# fit HEADROOM. One frame under each headroom size reads those cells back, and frames of a lossy queue then count
# the free shared pool.
PROBE = {"FLOOR": 64, "ALPHA": 0, "XOFF": 0x7FFF, "XON": 0, "SHARED_POOL": 3}
PROBE_HEADROOM = range(4)
SHARED_PROBES = 4
PSN_STRIDE = 64

# counters left out of the final comparison: the model here does not count PFC frames
UNCOUNTED = ("PFC_XOFF_FRAMES", "PFC_XON_FRAMES")


def every_mix():
    """Each set that takes some registers from the new set and the rest from the old, by a name that says which."""
    names = list(OLD)
    mixes = {}
    for mask in range(1, (1 << len(names)) - 1):
        new = [name for bit, name in enumerate(names) if mask >> bit & 1]
        old = [name for name in names if name not in new]
        values = {name: NEW[name] if name in new else OLD[name] for name in names}
        mixes[f"new {', '.join(new)} with old {', '.join(old)}"] = values
    return mixes


class MeetEnv(PortsEnv):
    """While a step runs, frames and register writes go into a script in place of the model, and host packets
    are kept until the step's outcome is known."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.lossless = True
        self.script = None
        self.collected = None

    def _model_receive(self, record):
        if self.script is None:
            super()._model_receive(record)
        else:
            self.script.append(("frame", record))

    def _host_packet(self, frame):
        if self.collected is None:
            super()._host_packet(frame)
        else:
            self.collected.append(frame)

    async def write_step(self, addr, value):
        await self.write(addr, value, model=False)
        self.script.append(("write", addr, value))


def view_counters():
    names = [("ADMIT", regs.port_stat(0, "ADMIT")), ("RX_FRAMES", regs.port_stat(0, "RX_FRAMES")),
             ("DROP_UNKNOWN_QP", regs.port_stat(0, "DROP_UNKNOWN_QP")),
             ("QP_LIMIT_MARK", regs.port_stat(0, "QP_LIMIT_MARK"))]
    for prio in (PRIO, PROBE_PRIO):
        for reason in regs.DROP_REASONS:
            names.append((f"queue{prio}.{reason}", regs.drop_stat(prio, reason)))
    return names


def replay(base, script, train, boundary, mix=None, override=None):
    """The step's outcomes with the train's COMMIT before train frame boundary. With a mix, that frame is decided
    under the mixed set and the COMMIT follows it."""
    override = override or (lambda model, values: model.threshold_override(0, PRIO, values))
    model = base.copy()
    outcomes = {}
    position = 0
    for event in script:
        if event[0] == "write":
            model.write(event[1], event[2])
            continue
        record = event[1]
        is_train = position < len(train) and record is train[position]
        if is_train and position == boundary and mix is None:
            model.write(regs.COMMIT, 1)
        if is_train and position == boundary and mix is not None:
            with override(model, mix):
                outcomes[id(record)] = model.receive(record.port, record.wire, record.fcs_error)
            model.write(regs.COMMIT, 1)
        else:
            outcomes[id(record)] = model.receive(record.port, record.wire, record.fcs_error)
        if is_train:
            position += 1
            if position == len(train) == boundary:
                model.write(regs.COMMIT, 1)
    return model, outcomes


def expected_view(base, model, outcomes, script, counters):
    admitted = frozenset(event[1].psn for event in script
                         if event[0] == "frame" and outcomes[id(event[1])].forwarded)
    return {
        "admitted": admitted,
        "CHARGED": model.charged_total - base.charged_total,
        "QP OCC": model.qps[QPN & 0xFFF].occ,
        "LOSSLESS_DROP": model.int_status >> regs.INT_LOSSLESS_DROP & 1,
        "counters": {name: model.counter(addr) for name, addr in counters},
    }


def differences(view, seen):
    fields = [key for key in ("admitted", "CHARGED", "QP OCC", "LOSSLESS_DROP") if view[key] != seen[key]]
    fields += [f"{name} {value} against {seen['counters'][name]}" for name, value in view["counters"].items()
               if value != seen["counters"][name]]
    return fields


def describe(view, train):
    first = train[0].psn
    frames = sorted(psn - first for psn in view["admitted"] if psn - first < len(train))
    return (f"train frames admitted {frames}, {len(view['admitted']) - len(frames)} read-back frames admitted, "
            f"CHARGED up by {view['CHARGED']}, QP OCC {view['QP OCC']}")


async def commit_now(env):
    """Writes COMMIT and returns the cycle in which its s_axil_bvalid rises."""
    dut = env.dut
    rise = []

    async def watch():
        while not rise:
            await RisingEdge(dut.clk)
            if dut.s_axil_bvalid.value:
                rise.append(env.cycle)

    watcher = cocotb.start_soon(watch())
    await env.write(regs.COMMIT, 1, model=False)
    if not rise:
        watcher.cancel()
        raise CheckError("COMMIT write finished without s_axil_bvalid seen")
    return rise[0]


async def write_set(env, values, commit):
    for name, value in values.items():
        await env.write(regs.threshold_addrs(0, PRIO)[name], value)
    if commit:
        await env.write(regs.COMMIT, 1)


async def drain_step(env, model, script, outcomes, collected, label):
    """Take the step's packets with their chosen outcomes, then drain the host and credits."""
    env.model = model
    for event in script:
        if event[0] != "frame":
            continue
        record = event[1]
        record.outcome = outcomes[id(record)]
        if record.outcome.forwarded:
            key = (record.outcome.meta.port, record.outcome.meta.qprio)
            env.expected.setdefault(key, deque()).append(record.outcome)
    for frame in collected:
        env._host_packet(frame)
    for key, queue in env.expected.items():
        if queue:
            env.error(f"{label}: {len(queue)} packets of queue {key} not delivered")
            queue.clear()
    env.credit_hold = False
    while env.credit_queue:
        await ClockCycles(env.dut.clk, 16)
    await ClockCycles(env.dut.clk, 64)


async def run_step(env, index, offset, check_mixes):
    dut = env.dut
    beats = FRAME_BEATS[env.num_ports]
    counters = view_counters()

    # old set active, new set in the shadow
    await write_set(env, OLD, commit=True)
    await write_set(env, NEW, commit=False)
    await env.write(regs.INT_STATUS, 0x3F)

    # host stalled behind a strict-priority filler longer than the host stage, so no cell of the step is read
    env.host.pause = True
    env.credit_hold = True
    env.queue_frame(packets.udp_sized(9000, seed=index), 0)
    await env.wait_idle()
    await ClockCycles(dut.clk, 200)
    charged = await env.read(regs.CHARGED)
    base = env.model.copy()
    env.script = []
    env.collected = []

    # train with the COMMIT among its decisions
    psn = index * PSN_STRIDE
    start = env.cycle + 40
    train = []
    for position in range(TRAIN):
        record = env.queue_frame(packets.roce_sized(QPN, 64, psn=psn, dscp=8 * PRIO), 0, not_before=start)
        record.psn = psn
        psn += 1
        train.append(record)
    while env.cycle < start + (TRAIN // 2) * beats + offset:
        await RisingEdge(dut.clk)
    bvalid = await commit_now(env)
    await env.wait_idle()
    await ClockCycles(dut.clk, 64)

    # read-back frames
    for name, value in PROBE.items():
        addr = regs.threshold_addrs(0, PRIO)[name]
        await env.write_step(addr, value)
    for headroom in PROBE_HEADROOM:
        await env.write_step(regs.port_reg(0, regs.P_HEADROOM), headroom)
        await env.write_step(regs.COMMIT, 1)
        record = env.queue_frame(packets.roce_sized(QPN, 60, psn=psn, dscp=8 * PRIO), 0)
        record.psn = psn
        psn += 1
        await env.wait_idle()
        await ClockCycles(dut.clk, 40)
    for _ in range(SHARED_PROBES):
        record = env.queue_frame(packets.roce_sized(QPN, 60, psn=psn, dscp=8 * PROBE_PRIO), 0)
        record.psn = psn
        psn += 1
    await env.wait_idle()
    await ClockCycles(dut.clk, 64)

    # what the step left, with the host still stalled
    seen = {
        "CHARGED": await env.read(regs.CHARGED) - charged,
        "QP OCC": (await env.qp_read(QPN & 0xFFF)).occ,
        "LOSSLESS_DROP": await env.read(regs.INT_STATUS) >> regs.INT_LOSSLESS_DROP & 1,
        "counters": {name: await env.read64(addr) for name, addr in counters},
    }
    env.host.pause = False
    for _ in range(200):
        if not await env.read(regs.BUF_USED) and env.host.idle():
            break
        await ClockCycles(dut.clk, 32)
    await ClockCycles(dut.clk, 64)
    script, env.script = env.script, None
    collected, env.collected = env.collected, None
    metas = [Meta.unpack(frame.tuser[0], 0) for frame in collected]
    seen["admitted"] = frozenset(meta.psn for meta in metas if meta.roce)

    # whole-set boundaries that explain the step
    candidates = {}
    for boundary in range(TRAIN + 1):
        model, outcomes = replay(base, script, train, boundary)
        candidates[boundary] = (model, outcomes, expected_view(base, model, outcomes, script, counters))
    views = [entry[2] for entry in candidates.values()]
    mixes = {}
    if check_mixes:
        for boundary in range(TRAIN):
            for name, values in MIXES.items():
                model, outcomes = replay(base, script, train, boundary, values)
                view = expected_view(base, model, outcomes, script, counters)
                mixes[(boundary, name)] = (model, outcomes, view, values)
                if view in views:
                    env.error(f"the read-back does not tell {name} at train frame {boundary} from a whole set")
    matches = [boundary for boundary, entry in candidates.items() if entry[2] == seen]
    decided = [env.decision_cycles(record, start=record.start_cycle)[0] for record in train]

    if len(matches) > 1:
        env.error(f"offset {offset}: the read-back does not tell boundaries {matches} apart")
    if matches:
        boundary = matches[0]
        model, outcomes, _ = candidates[boundary]
        env.log.info("offset %d: bvalid of COMMIT at cycle %d, first frame under the new set is train frame %d "
                     "(first beats of frames %d and %d at cycles %s)", offset, bvalid, boundary, boundary - 1,
                     boundary, [record.start_cycle for record in train[max(boundary - 1, 0):boundary + 1]])
        if not 0 < boundary < TRAIN:
            env.error(f"offset {offset}: the COMMIT at cycle {bvalid} fell outside the train (boundary {boundary})")
    else:
        boundary = None
        first = train[0].psn
        admitted = sorted(psn - first for psn in seen["admitted"] if psn - first < TRAIN)
        positions = range(max(admitted[0] - 1, 0), min(admitted[-1] + 2, TRAIN)) if admitted else range(TRAIN)
        catalogue = every_mix()
        for position in positions:
            for name, values in catalogue.items():
                model, outcomes = replay(base, script, train, position, values)
                view = expected_view(base, model, outcomes, script, counters)
                mixes[(position, name)] = (model, outcomes, view, values)
        found = [key for key, entry in mixes.items() if entry[2] == seen]
        case = (f"offset {offset}: train of {TRAIN} two-cell frames of queue (0, {PRIO}) every {beats} cycles from "
                f"cycle {train[0].start_cycle}, bvalid of COMMIT at cycle {bvalid}")
        if found:
            position = found[0][0]
            mixed = [mixes[key][3] for key in found if key[0] == position]
            new = [name for name in OLD if all(values[name] == NEW[name] for values in mixed)]
            old = [name for name in OLD if all(values[name] == OLD[name] for values in mixed)]
            open_names = [name for name in OLD if name not in new and name not in old]
            model, outcomes = mixes[found[0]][:2]
            env.error(f"{case}; expected boundary {position} ({describe(candidates[position][2], train)}) or "
                      f"{position + 1} ({describe(candidates[position + 1][2], train)}); seen: "
                      f"{describe(seen, train)}; that is train frame {position} (first beat at cycle "
                      f"{train[position].start_cycle}) decided with new {', '.join(new)} and old {', '.join(old)}"
                      + (f" ({', '.join(open_names)} not told apart)" if open_names else ""))
        else:
            nearest = min(range(TRAIN + 1), key=lambda k: abs(decided[min(k, TRAIN - 1)] - bvalid))
            views = {f"boundary {key}": entry[2] for key, entry in candidates.items()}
            views.update({f"{key[1]} at train frame {key[0]}": entry[2] for key, entry in mixes.items()})
            closest = min(views, key=lambda key: len(differences(views[key], seen)))
            env.error(f"{case}; expected one whole set, near boundary {nearest}: "
                      f"{describe(candidates[nearest][2], train)}; seen: {describe(seen, train)}; no whole set or "
                      f"single mix explains it, the closest is {closest}, which differs in "
                      f"{differences(views[closest], seen)}")
            raise CheckError(env.errors[-1])

    # the step's packets against the chosen outcomes, then the host and credits drain
    await drain_step(env, model, script, outcomes, collected, f"offset {offset}")
    return boundary, bvalid, [record.start_cycle for record in train]


def check_latency(env, steps, train_length):
    """The header event of train frame i enters the QP pipeline at its first beat and a fixed latency, or a cycle
    later behind a reserved cycle. The boundary of every step must fit one such latency."""
    strict = [0, 1 << 30]
    loose = [0, 1 << 30]
    for offset, (boundary, bvalid, starts) in steps.items():
        if boundary is None or not 0 < boundary < train_length:
            continue
        latest = bvalid - starts[boundary - 1] - 1
        strict = [max(strict[0], bvalid - starts[boundary]), min(strict[1], latest)]
        loose = [max(loose[0], bvalid - starts[boundary] - 1), min(loose[1], latest)]
    env.log.info("latency from a frame's first beat to its header event in the QP pipeline: %s, or %s with "
                 "one reserved cycle", strict, loose)
    if loose[0] > loose[1]:
        env.error(f"no latency from first beat to the QP pipeline puts every step's boundary at the cycle "
                  f"s_axil_bvalid of COMMIT rises: {[(o, step[0], step[1]) for o, step in steps.items()]}")


@cocotb.test()
async def commit_meets_admission(dut):
    """COMMIT swept over the cycles around a train of decisions of one queue: each decision takes one whole set."""
    env = MeetEnv(dut, seed=907)
    offsets = OFFSETS[env.num_ports]

    async def body():
        cfg = 1 | (FILLER_PRIO << 1) | (1 << (8 + PRIO))
        await env.bring_up(qpns=(QPN,), ports=1, shared_pool=OLD["SHARED_POOL"], alpha=0, floor=0,
                           port_regs={regs.P_CFG: lambda port: cfg if port == 0 else 0},
                           queue_regs={(0, PROBE_PRIO, regs.Q_ALPHA): 3, (0, FILLER_PRIO, regs.Q_FLOOR): 400},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        env.driver.set_rate(0, None)

        steps = {}
        for index, offset in enumerate(offsets):
            steps[offset] = await run_step(env, index, offset, check_mixes=index == 0)
        env.log.info("boundary by COMMIT offset: %s", {offset: step[0] for offset, step in steps.items()})

        check_latency(env, steps, TRAIN)

        # every counter of the run, the idle state and the PFC frames
        for name, addr in env.model.counter_addrs():
            if name.split(".")[-1] in UNCOUNTED:
                continue
            seen = await env.read64(addr)
            if seen != env.model.counter(addr):
                env.error(f"counter {name} at 0x{addr:04x}: read {seen}, model {env.model.counter(addr)}")
        await env.check_idle_state((QPN,))
        for port, frames in enumerate(env.port_pfc):
            for cycle, frame in frames:
                if port != 0 or frame["enables"] & ~(1 << PRIO):
                    env.error(f"PFC frame of port {port} at cycle {cycle} enables 0x{frame['enables']:02x}")
        if env.cnp_seen:
            env.error(f"{len(env.cnp_seen)} CNP requests without ECN")
        env.check()

    await watchdog(body(), 200000 + 12000 * len(offsets))


# one-cell READ responses of a lossy queue, so that KP1 decides one in every cycle
CARVE_PRIO = 1
CARVE_TRAIN = 16
CARVE_OFFSETS = {1: range(4), 4: range(8)}
CELL_BEATS = {1: 1, 4: 4}
CARVE_FILLER = 3000
FILLED_CARVE = 4
FILLED_SHARED = 2
LOW_CARVE = FILLED_CARVE
HIGH_CARVE = FILLED_CARVE + CARVE_TRAIN

# Every step first charges 4 carved responses and 2 shared cells under the old set, so the low carve is full and a
# response misses it. Under a shared pool of 4 the first two misses are admitted and the rest dropped, under 2
# every miss is dropped, and under 64 every miss is admitted. A decision that takes CARVE from one set and
# SHARED_POOL from the other therefore reads back unlike either whole set. After a clear the misses are not
# counted.
CARVE_MOVES = {
    "raise": ({"CARVE": LOW_CARVE, "SHARED_POOL": 4}, {"CARVE": HIGH_CARVE, "SHARED_POOL": 64}),
    "lower": ({"CARVE": HIGH_CARVE, "SHARED_POOL": 4}, {"CARVE": LOW_CARVE, "SHARED_POOL": 2}),
    "clear": ({"CARVE": HIGH_CARVE, "SHARED_POOL": 4}, {"CARVE": 0, "SHARED_POOL": 2}),
}
# train frame whose first beat the COMMIT write starts at, with the offset, to bring the boundary near the middle
CARVE_AIM = 10
CARVE_ADDRS = {"CARVE": regs.port_reg(0, regs.P_CARVE), "SHARED_POOL": regs.SHARED_POOL}


@contextmanager
def carve_override(model, values):
    """Decisions inside read these registers, by name, in place of the active ones."""
    saved = {CARVE_ADDRS[name]: model.active[CARVE_ADDRS[name]] for name in values}
    model.active.update({CARVE_ADDRS[name]: value for name, value in values.items()})
    try:
        yield
    finally:
        model.active.update(saved)


def carve_mixes(old, new):
    return {"new CARVE with old SHARED_POOL": dict(old, CARVE=new["CARVE"]),
            "old CARVE with new SHARED_POOL": dict(new, CARVE=old["CARVE"])}


def carve_counters():
    names = [(name, regs.port_stat(0, name)) for name in ("RX_FRAMES", "ADMIT", "CARVE_ADMIT", "CARVE_MISS")]
    names += [(f"queue{CARVE_PRIO}.{reason}", regs.drop_stat(CARVE_PRIO, reason)) for reason in regs.DROP_REASONS]
    return names


def outcome_class(outcome):
    if not outcome.forwarded:
        return "dropped"
    return "carved" if outcome.carved else "admitted"


def carve_view(base, model, outcomes, script):
    frames = {event[1].psn: outcome_class(outcomes[id(event[1])]) for event in script if event[0] == "frame"}
    return {
        "frames": frames,
        "CHARGED": model.charged_total - base.charged_total,
        "CARVE_USED": model.carve_port_used[0],
        "SHARED_USED": model.shared_total,
        "QP OCC": model.qps[QPN & 0xFFF].occ,
        "counters": {name: model.counter(addr) for name, addr in carve_counters()},
    }


def carve_differences(view, seen):
    fields = [key for key in ("CHARGED", "CARVE_USED", "SHARED_USED", "QP OCC") if view[key] != seen[key]]
    fields += [f"frame {psn} {kind} against {seen['frames'][psn]}" for psn, kind in view["frames"].items()
               if kind != seen["frames"][psn]]
    fields += [f"{name} {value} against {seen['counters'][name]}" for name, value in view["counters"].items()
               if value != seen["counters"][name]]
    return fields


def describe_train(view, train):
    return " ".join(view["frames"][record.psn][0] for record in train)


async def carve_step(env, index, move, offset):
    dut = env.dut
    old, new = CARVE_MOVES[move]
    beats = CELL_BEATS[env.num_ports]
    counters = carve_counters()

    # old set active, new set in the shadow
    for name, value in old.items():
        await env.write(CARVE_ADDRS[name], value)
    await env.write(regs.COMMIT, 1)
    for name, value in new.items():
        await env.write(CARVE_ADDRS[name], value)

    # host stalled behind the filler
    env.host.pause = True
    env.credit_hold = True
    env.queue_frame(packets.udp_sized(CARVE_FILLER, seed=index), 0)
    await env.wait_idle()
    await ClockCycles(dut.clk, 100)
    charged = await env.read(regs.CHARGED)
    base = env.model.copy()
    env.script = []
    env.collected = []
    psn = index * PSN_STRIDE

    def one_cell(opcode, not_before=None):
        nonlocal psn
        frame = packets.roce_sized(QPN, 60, psn=psn, dscp=8 * CARVE_PRIO, opcode=opcode)
        record = env.queue_frame(frame, 0, not_before=not_before)
        record.psn = psn
        psn += 1
        return record

    # low carve and part of the shared pool filled
    for _ in range(FILLED_CARVE):
        one_cell(packets.OP_RC_READ_ONLY)
    for _ in range(FILLED_SHARED):
        one_cell(packets.OP_RC_SEND_ONLY)
    await env.wait_idle()
    await ClockCycles(dut.clk, 40)

    # train with the COMMIT among its decisions
    start = env.cycle + 40
    train = [one_cell(packets.OP_RC_READ_ONLY, not_before=start) for _ in range(CARVE_TRAIN)]
    while env.cycle < start + CARVE_AIM * beats + offset:
        await RisingEdge(dut.clk)
    bvalid = await commit_now(env)
    await env.wait_idle()
    await ClockCycles(dut.clk, 64)

    # pools and counters with the host still stalled
    seen = {
        "CHARGED": await env.read(regs.CHARGED) - charged,
        "CARVE_USED": await env.read(regs.port_reg(0, regs.P_CARVE_USED)),
        "SHARED_USED": await env.read(regs.SHARED_USED),
        "QP OCC": (await env.qp_read(QPN & 0xFFF)).occ,
        "counters": {name: await env.read64(addr) for name, addr in counters},
    }
    env.host.pause = False
    for _ in range(200):
        if not await env.read(regs.BUF_USED) and env.host.idle():
            break
        await ClockCycles(dut.clk, 32)
    await ClockCycles(dut.clk, 64)
    script, env.script = env.script, None
    collected, env.collected = env.collected, None
    metas = [Meta.unpack(frame.tuser[0], 0) for frame in collected]
    delivered = {meta.psn: "carved" if meta.cells == 0 else "admitted" for meta in metas if meta.roce}
    seen["frames"] = {event[1].psn: delivered.get(event[1].psn, "dropped") for event in script if event[0] == "frame"}

    # whole-set boundaries that explain the step
    candidates = {}
    for boundary in range(CARVE_TRAIN + 1):
        model, outcomes = replay(base, script, train, boundary)
        candidates[boundary] = (model, outcomes, carve_view(base, model, outcomes, script))
    views = [entry[2] for entry in candidates.values()]
    mixes = {}
    for boundary in range(CARVE_TRAIN):
        for name, values in carve_mixes(old, new).items():
            model, outcomes = replay(base, script, train, boundary, values, carve_override)
            mixes[(boundary, name)] = (model, outcomes, carve_view(base, model, outcomes, script))
    matches = [boundary for boundary, entry in candidates.items() if entry[2] == seen]
    case = (f"{move} CARVE {old['CARVE']} to {new['CARVE']}, offset {offset}: train of {CARVE_TRAIN} one-cell READ "
            f"responses of queue (0, {CARVE_PRIO}) every {beats} cycles from cycle {train[0].start_cycle}, bvalid "
            f"of COMMIT at cycle {bvalid}")

    if len(matches) > 1:
        env.error(f"{case}: the read-back does not tell boundaries {matches} apart")
    if matches:
        boundary = matches[0]
        model, outcomes, view = candidates[boundary]
        env.log.info("%s: first response under the new set is train frame %d, outcomes %s, CARVE_USED %d, "
                     "SHARED_USED %d", case, boundary, describe_train(view, train), view["CARVE_USED"],
                     view["SHARED_USED"])
        if not 0 < boundary < CARVE_TRAIN:
            env.error(f"{case}: the COMMIT fell outside the train (boundary {boundary})")
        for position in (boundary - 1, boundary):
            inside = 0 <= position < CARVE_TRAIN
            split = [mixes[(position, name)][2] for name in carve_mixes(old, new)] if inside else []
            if split and all(view in views for view in split):
                env.error(f"{case}: the read-back does not tell a split set at train frame {position} from a whole "
                          f"set")
    else:
        boundary = None
        found = [key for key, entry in mixes.items() if entry[2] == seen]
        if found:
            position, name = found[0]
            env.error(f"{case}; expected one whole set, boundary {position} "
                      f"({describe_train(candidates[position][2], train)}) or {position + 1} "
                      f"({describe_train(candidates[position + 1][2], train)}); seen "
                      f"{describe_train(seen, train)}, that is train frame {position} decided with {name}")
            model, outcomes = mixes[found[0]][:2]
        else:
            labelled = {f"boundary {key}": entry[2] for key, entry in candidates.items()}
            labelled.update({f"{key[1]} at train frame {key[0]}": entry[2] for key, entry in mixes.items()})
            closest = min(labelled, key=lambda key: len(carve_differences(labelled[key], seen)))
            env.error(f"{case}; no whole set or split set explains the read-back (train {describe_train(seen, train)}, "
                      f"CARVE_USED {seen['CARVE_USED']}, SHARED_USED {seen['SHARED_USED']}); the closest is "
                      f"{closest}, which differs in {carve_differences(labelled[closest], seen)}")
            raise CheckError(env.errors[-1])

    # the step's packets against the chosen outcomes, then the host and credits drain
    await drain_step(env, model, script, outcomes, collected, case)
    return boundary, bvalid, [record.start_cycle for record in train]


@cocotb.test()
async def commit_moves_carve_among_read_responses(dut):
    """COMMIT that raises, lowers or clears CARVE swept over the cycles of a train of carve decisions of one port:
    each response is carved or misses by the CARVE of the one set it is judged under, and responses carved under
    the old set stay in the carve above a lowered CARVE."""
    env = MeetEnv(dut, seed=911)
    env.lossless = False
    offsets = CARVE_OFFSETS[env.num_ports]

    async def body():
        await env.bring_up(qpns=(QPN,), ports=1, shared_pool=0, alpha=0, floor=0,
                           port_regs={regs.P_CFG: lambda port: 1 | (FILLER_PRIO << 1) if port == 0 else 0},
                           queue_regs={(0, CARVE_PRIO, regs.Q_ALPHA): 3, (0, FILLER_PRIO, regs.Q_FLOOR): 400},
                           global_regs={regs.STRICT_MASK: 1 << FILLER_PRIO})
        env.driver.set_rate(0, None)

        steps = {}
        index = 0
        for move in CARVE_MOVES:
            for offset in offsets:
                steps[(move, offset)] = await carve_step(env, index, move, offset)
                index += 1
        env.log.info("boundary by move and COMMIT offset: %s", {key: step[0] for key, step in steps.items()})
        check_latency(env, steps, CARVE_TRAIN)

        # every counter of the run and the idle state
        for name, addr in env.model.counter_addrs():
            seen = await env.read64(addr)
            if seen != env.model.counter(addr):
                env.error(f"counter {name} at 0x{addr:04x}: read {seen}, model {env.model.counter(addr)}")
        await env.check_idle_state((QPN,))
        for addr, expected in ((regs.port_reg(0, regs.P_CARVE_USED), env.model.carve_port_used[0]),
                               (regs.SHARED_USED, env.model.shared_total)):
            seen = await env.read(addr)
            if seen != expected or expected:
                env.error(f"register 0x{addr:04x} reads {seen} after the drain, model {expected}")
        for port, frames in enumerate(env.port_pfc):
            if frames:
                env.error(f"{len(frames)} PFC frames of port {port} in a lossy test")
        if env.cnp_seen:
            env.error(f"{len(env.cnp_seen)} CNP requests without ECN")
        env.check()

    await watchdog(body(), 100000 + 6000 * len(CARVE_MOVES) * len(offsets))
