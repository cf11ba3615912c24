import os
import random
import re

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from kpenv import CheckError, random_pause, regs, watchdog
from kpmac import wire_record
from kppower import BANKS, QPNS, FrameMaker, ListSource, PowerEnv, enable_pause_reception
from kprate import watch_tx_pause
from kprx import pfc_frame

SCAN_CYCLES = 2000
IDLE_CYCLES = 1000
FIRST_CYCLES = 8
# the reset leaves the Q-Channel stopped, and with qreqn high the exit raises qacceptn and the readies here
READY_FROM_CYCLE = 5
FRAMES_PER_PORT = {1: 160, 4: 48}
TABLE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "checkers")

# outputs of the table under Clock and reset
LOW_AFTER_RESET = ("mac_rx_tready", "pfc_req", "pfc_tvalid", "tx_pause", "host_tvalid", "cnp_tvalid",
                   "s_axil_bvalid", "s_axil_rvalid", "qdeny", "irq")
READY_AFTER_RESET = ("cr_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")
QACTIVE_INPUTS = ("mac_rx_tvalid", "cr_tvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid")
HANDSHAKES = (("cr_tready", "cr_tvalid"), ("s_axil_awready", "s_axil_awvalid"), ("s_axil_wready", "s_axil_wvalid"),
              ("s_axil_arready", "s_axil_arvalid"))
RESPONSE_TO = {"s_axil_rvalid": "s_axil_arready", "s_axil_bvalid": "s_axil_wready"}
SAMPLED = LOW_AFTER_RESET + READY_AFTER_RESET + QACTIVE_INPUTS + ("qacceptn", "qactive", "scan_en")

# pause times that outlast the scan window on both builds, and short ones for the check after the reset
LONG_TIMES = (2000, 0xFFFF)
SHORT_TIMES = (20, 300)
# a control frame of this length is held after its second beat while scan_en is high: a PFC frame in KP4, and in
# KP1, whose 64-byte frames take one beat, a longer control frame that is consumed
HELD_CONTROL_BYTES = {1: 200, 4: 64}
HELD_AT_BEAT = 2


def gate_table(num_ports):
    """Gate names in the order of the monitor's gate_on, and the register bits counted each cycle."""
    path = os.path.join(TABLE_DIR, f"kp_cg_table_kp{num_ports}.svh")
    names = {}
    total_bits = None
    with open(path) as table:
        for line in table:
            match = re.match(r"assign cg_enable\[(\d+)\] = kp_top\.(\S+)\.gate_en", line)
            if match:
                names[int(match[1])] = match[2]
            match = re.match(r"localparam longint CG_TOTAL_BITS = (\d+);", line)
            if match:
                total_bits = int(match[1])
    if not names or total_bits is None:
        raise CheckError(f"no gate list or CG_TOTAL_BITS in {os.path.basename(path)}")
    return [names.get(gate, f"gate {gate}") for gate in range(max(names) + 1)], total_bits


class GateProbe:
    """Per-cycle view of the clock-enable monitor: its counters and which gates are closed."""

    def __init__(self, env):
        self.env = env
        self.monitor = env.attach_monitor()
        try:
            self.gate_on = env.dut.u_cg_monitor.g_table.gate_on
        except AttributeError as exc:
            raise CheckError(f"gate_on of the clock-enable monitor is not visible: {exc}") from None
        self.names, self.total_bits = gate_table(env.num_ports)
        if len(self.gate_on) != len(self.names):
            raise CheckError(f"the monitor has {len(self.gate_on)} gates, its table lists {len(self.names)}")

    def closed(self):
        on = int(self.gate_on.value)
        return [name for gate, name in enumerate(self.names) if not on >> gate & 1]


async def check_idle_gating(env, probe, label, cycles=IDLE_CYCLES):
    """With scan_en low and nothing offered, some register bits are gated off in every cycle."""
    dut = env.dut
    await FallingEdge(dut.clk)
    total_start, off_start = probe.monitor.counts()
    last_total, last_off = total_start, off_start
    flat = 0
    first_flat = None
    bad_total = 0
    for index in range(cycles):
        await FallingEdge(dut.clk)
        total, off = probe.monitor.counts()
        if off == last_off:
            flat += 1
            if first_flat is None:
                first_flat = index + 1
        if total - last_total != probe.total_bits:
            bad_total += 1
        last_total, last_off = total, off

    counted = total - total_start
    fraction = (off - off_start) / counted if counted else 0.0
    env.log.info("%s: gated fraction %.4f over %d cycles, %d of %d gates closed in the last", label, fraction,
                 cycles, len(probe.closed()), len(probe.names))
    if bad_total:
        env.error(f"{label}: cg_total_q did not grow by {probe.total_bits} in {bad_total} of {cycles} cycles")
    if flat:
        env.error(f"{label}: cg_off_q did not grow in {flat} of {cycles} idle cycles, first in cycle {first_flat}")


async def scan_window(env, probe, label, cycles=SCAN_CYCLES):
    """Holds scan_en high for cycles cycles and checks that every gate is open in each of them."""
    dut = env.dut

    # Quiet the stream models and drop what the host takes, because the outputs mean nothing while scan_en is
    # high. The host keeps tready high, so that the bound checker of stalled host data cannot fire.
    env.in_reset = True
    env.port_up = False
    env.host.clear_pause_generator()
    env.host.pause = False
    env._host_packet = lambda frame: None
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    closed_before = probe.closed()
    await RisingEdge(dut.clk)
    dut.scan_en.value = 1

    await FallingEdge(dut.clk)
    total_start, off_start = probe.monitor.counts()
    last_total, last_off = total_start, off_start
    grown = closed = bad_total = 0
    first_grown = first_closed = None
    for index in range(cycles):
        shut = probe.closed()
        if shut:
            closed += 1
            if first_closed is None:
                first_closed = (index + 1, shut)
        await FallingEdge(dut.clk)
        total, off = probe.monitor.counts()
        if off != last_off:
            grown += 1
            if first_grown is None:
                first_grown = (index + 1, off - last_off)
        if total - last_total != probe.total_bits:
            bad_total += 1
        last_total, last_off = total, off
    await RisingEdge(dut.clk)
    dut.scan_en.value = 0
    await RisingEdge(dut.clk)

    env.log.info("%s: %d gates closed before scan_en rose, %d banks asleep; over %d cycles cg_off_q grew by %d, "
                 "%d cycles with a gate closed", label, len(closed_before), probe.monitor.asleep(), cycles,
                 off - off_start, closed)
    if not closed_before:
        env.error(f"{label}: no gate was closed before scan_en rose, so the window shows nothing")
    if bad_total:
        env.error(f"{label}: cg_total_q did not grow by {probe.total_bits} in {bad_total} of {cycles} cycles")
    if grown:
        cycle, bits = first_grown
        env.error(f"{label}: cg_off_q grew in {grown} of {cycles} cycles with scan_en high, first in cycle {cycle} "
                  f"by {bits} bits")
    if closed:
        cycle, names = first_closed
        env.error(f"{label}: a gate was closed in {closed} of {cycles} cycles with scan_en high, first in cycle "
                  f"{cycle}: {', '.join(names[:6])}{' ...' if len(names) > 6 else ''} ({len(names)} gates)")


async def sample_first_cycles(dut, trace):
    """Outputs in the middle of the cycle in which rst_n rises and of the cycles after it.

    rst_n rises just after a clock edge, so the cycle it rises in is cycle 0 and the first edge after the rise
    starts cycle 1, the count by which internal state leaves reset two edges after the rise."""
    while int(dut.rst_n.value):
        await FallingEdge(dut.clk)
    while not int(dut.rst_n.value):
        await FallingEdge(dut.clk)
    for _ in range(FIRST_CYCLES):
        trace.append({name: int(getattr(dut, name).value) for name in SAMPLED})
        await FallingEdge(dut.clk)


def check_first_cycles(env, trace, label):
    if len(trace) != FIRST_CYCLES:
        env.error(f"{label}: {len(trace)} cycles sampled after reset, expected {FIRST_CYCLES}")
    # once a channel has taken an access its ready may fall and its response may come, because one access of
    # a kind is open at a time
    taken = set()
    for cycle, sample in enumerate(trace):
        wrong = [f"{name} 0x{sample[name]:x}" for name in LOW_AFTER_RESET
                 if sample[name] and RESPONSE_TO.get(name) not in taken]
        if sample["qacceptn"] != int(cycle >= READY_FROM_CYCLE):
            wrong.append(f"qacceptn {sample['qacceptn']}")
        if cycle >= READY_FROM_CYCLE:
            wrong += [f"{name} 0" for name in READY_AFTER_RESET if not sample[name] and name not in taken]
        else:
            wrong += [f"{name} 1" for name in READY_AFTER_RESET if sample[name]]
        if any(sample[name] for name in QACTIVE_INPUTS) and not sample["qactive"]:
            wrong.append("qactive 0 with a valid input high")
        if sample["scan_en"]:
            wrong.append("scan_en high (testbench)")
        if wrong:
            env.error(f"{label}: cycle {cycle} after reset: {', '.join(wrong)}")
        for ready, valid in HANDSHAKES:
            if sample[ready] and sample[valid]:
                taken.add(ready)
    if not any(sample[name] for sample in trace for name in QACTIVE_INPUTS):
        env.error(f"{label}: no valid input was high in the cycles sampled, so qactive was not checked")
    readies = [tuple(sample[name] for name in READY_AFTER_RESET) for sample in trace]
    env.log.info("%s: cr_tready, awready, wready, arready in cycles 0 to %d after reset: %s", label,
                 len(trace) - 1, readies)


async def check_reset_state(env, label, qpns=()):
    """Registers, counters, STATUS and QP entries read their reset values."""
    wrong = []
    values = regs.reset_values(env.num_ports)
    for addr, value in sorted(values.items()):
        seen = await env.read(addr)
        if seen != value:
            wrong.append(f"0x{addr:04x} read 0x{seen:08x}, reset value 0x{value:08x}")
    for text in wrong[:8]:
        env.error(f"{label}: {text}")
    if len(wrong) > 8:
        env.error(f"{label}: {len(wrong)} registers off their reset value in all")

    status = await env.read(regs.STATUS)
    live = (status >> regs.STATUS_BANK_LIVE_LSB) & 0xFF
    awake = (status >> regs.STATUS_BANK_AWAKE_LSB) & 0xFF
    if not status & regs.STATUS_QP_INIT_DONE or status & regs.STATUS_Q_STOPPED or live or not awake & 1:
        env.error(f"{label}: STATUS 0x{status:08x} after the QP clear of an empty buffer")
    await env.check_qps(qpns)
    env.log.info("%s: %d register words read, %d off, STATUS 0x%08x", label, len(values), len(wrong), status)


async def reset_after_scan(env, label, qpns=()):
    """Reset with scan_en low, and the state that the reset gives."""
    trace = []
    sampler = cocotb.start_soon(sample_first_cycles(env.dut, trace))
    await env.reset()
    del env._host_packet

    # a register read from the first cycle, so that qactive meets a valid input
    read = cocotb.start_soon(env.read(regs.ID))
    await sampler
    await read
    check_first_cycles(env, trace, label)
    await env.wait_init()
    await check_reset_state(env, label, qpns)


def make_sources(env):
    sources = [ListSource() for _ in range(env.num_ports)]
    for port, source in enumerate(sources):
        env.driver.set_source(port, source)
    return sources


def queue_frames(env, sources, maker):
    records = []
    for index in range(FRAMES_PER_PORT[env.num_ports] * env.num_ports):
        port = index % env.num_ports
        record = wire_record(maker.wire(), port)
        records.append(record)
        sources[port].records.append(record)
    return records


async def checked_run(env, sources, maker, rng, label):
    """Frames on every port at line rate with the host stalling, checked against the model."""
    env.host.set_pause_generator(random_pause(rng, 0.3))
    records = queue_frames(env, sources, maker)
    while any(source.pending() for source in sources) or env.driver.busy():
        await ClockCycles(env.dut.clk, 16)
    await env.drain()
    forwarded = sum(1 for record in records if record.outcome is not None and record.outcome.forwarded)
    env.log.info("%s: %d frames sent, %d forwarded by the model, %d packets received", label, len(records),
                 forwarded, env.received)
    if not forwarded:
        env.error(f"{label}: the model forwards none of the {len(records)} frames")
    await env.finish(qpns=QPNS)


@cocotb.test()
async def scan_after_reset(dut):
    """scan_en high after reset with no traffic before it, then a reset and a checked run."""
    env = PowerEnv(dut, 901)
    rng = random.Random(901)
    maker = FrameMaker(random.Random(901))
    sources = make_sources(env)

    async def body():
        await env.reset()
        await env.wait_init()
        probe = GateProbe(env)
        await check_idle_gating(env, probe, "idle after reset")
        await scan_window(env, probe, "scan after reset")
        await reset_after_scan(env, "reset after the scan")
        await check_idle_gating(env, probe, "idle after the scan and reset")
        await env.bring_up(reset=False)
        await checked_run(env, sources, maker, rng, "traffic after the scan")

    await watchdog(body(), 300000)


@cocotb.test()
async def scan_after_traffic(dut):
    """A checked run, then scan_en high in the idle block, then a reset and a checked run."""
    env = PowerEnv(dut, 902)
    rng = random.Random(902)
    maker = FrameMaker(random.Random(902))
    sources = make_sources(env)

    async def body():
        await env.bring_up()
        probe = GateProbe(env)
        await checked_run(env, sources, maker, rng, "traffic before the scan")
        await check_idle_gating(env, probe, "idle after traffic")
        await scan_window(env, probe, "scan after traffic")

        await reset_after_scan(env, "reset after the scan", qpns=QPNS)
        await check_idle_gating(env, probe, "idle after the scan and reset")
        await env.bring_up(reset=False)
        await checked_run(env, sources, maker, rng, "traffic after the scan")

    await watchdog(body(), 400000)


@cocotb.test()
async def scan_with_banks_asleep(dut):
    """scan_en high with seven banks asleep, then a reset and a checked run."""
    env = PowerEnv(dut, 903)
    rng = random.Random(903)
    maker = FrameMaker(random.Random(903))
    sources = make_sources(env)

    async def body():
        await env.bring_up()
        probe = GateProbe(env)
        await checked_run(env, sources, maker, rng, "traffic before sleep")
        await env.wait_banks_asleep()
        asleep = probe.monitor.asleep()
        bank_gates = [name for name in probe.closed() if name.startswith("u_buf.g_bank")]
        env.log.info("%d banks asleep, closed bank gates: %s", asleep, ", ".join(bank_gates) or "none")
        if asleep != BANKS - 1:
            env.error(f"the monitor shows {asleep} banks asleep where BANK_AWAKE shows seven")
        await check_idle_gating(env, probe, "idle with banks asleep")
        await scan_window(env, probe, "scan with seven banks asleep")

        await reset_after_scan(env, "reset after the scan", qpns=QPNS)
        await env.bring_up(reset=False)
        await checked_run(env, sources, maker, rng, "traffic after the scan")

    await watchdog(body(), 400000)


def pause_every_port(env, sources, rng, bounds, length=64, kind="pfc"):
    """One PFC frame per port on every priority, with times drawn from bounds, queued on the port's source."""
    for port, source in enumerate(sources):
        record = wire_record(pfc_frame([rng.randint(*bounds) for _ in range(8)], length=length), port)
        record.kind = kind
        source.records.append(record)


async def check_all_paused(env, sources):
    """Waits for the frames to end and checks that every bit of tx_pause is high 10 cycles later."""
    while any(source.pending() for source in sources) or env.driver.busy():
        await RisingEdge(env.dut.clk)
    await ClockCycles(env.dut.clk, 10)
    paused = int(env.dut.tx_pause.value)
    if paused != (1 << 8 * env.num_ports) - 1:
        env.error(f"tx_pause 0x{paused:x} 10 cycles after a PFC frame on every priority of every port")


async def check_qactive(env, cycles, label):
    """qactive is high in every cycle while a pause timer runs, with every valid input low."""
    dut = env.dut
    low = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        if any(int(getattr(dut, name).value) for name in QACTIVE_INPUTS):
            continue
        if not int(dut.qactive.value):
            low += 1
    if low:
        env.error(f"{label}: qactive low in {low} of {cycles} cycles with pause timers running")


@cocotb.test()
async def scan_with_pause_timers(dut):
    """scan_en high with pause timers running on every port and a control frame held in its middle, then a reset
    and pause reception and traffic checked again."""
    env = PowerEnv(dut, 905)
    rx = watch_tx_pause(env)
    rng = random.Random(905)
    maker = FrameMaker(random.Random(905))
    sources = make_sources(env)

    async def body():
        await env.bring_up()
        probe = GateProbe(env)
        await enable_pause_reception(rx)
        pause_every_port(env, sources, rng, LONG_TIMES)
        await check_all_paused(env, sources)
        await check_qactive(env, 200, "timers running")

        # a control frame on every port, held after its second beat
        for port in range(env.num_ports):
            env.driver.stall(port, HELD_AT_BEAT)
        pause_every_port(env, sources, rng, LONG_TIMES, HELD_CONTROL_BYTES[env.num_ports], "held")
        for port in range(env.num_ports):
            await env.driver.wait_stalled(port)
        rx.nic.enabled = False
        await scan_window(env, probe, "scan with pause timers running and a control frame held")
        for port in range(env.num_ports):
            env.driver.release(port)

        await reset_after_scan(env, "reset after the scan", qpns=QPNS)
        rx.nic.enabled = True
        await check_idle_gating(env, probe, "idle after the scan and reset")
        await env.bring_up(reset=False)
        await enable_pause_reception(rx)
        pause_every_port(env, sources, rng, SHORT_TIMES)
        await check_all_paused(env, sources)
        await rx.wait_idle()
        for port in range(env.num_ports):
            paused = await rx.check_pause_register(port)
            if paused:
                env.error(f"port {port}: PFC_RX_PAUSE 0x{paused:02x} after the pauses ran out")
        if int(dut.tx_pause.value):
            env.error(f"tx_pause 0x{int(dut.tx_pause.value):x} after the pauses ran out")
        acted = len(rx.acted)
        env.log.info("%d PFC frames loaded the timers, tx_pause checked to cycle %d with %d violations", acted,
                     rx.nic.checked, rx.nic.violations)
        if acted != 2 * env.num_ports:
            env.error(f"{acted} PFC frames loaded the timer model, {2 * env.num_ports} were sent whole")
        await checked_run(env, sources, maker, rng, "traffic after the scan")

    await watchdog(body(), 400000)


# Last in the file, because a bound checker that stops the simulation while scan_en is high ends every
# case after it.
@cocotb.test()
async def scan_with_frames_in_flight(dut):
    """scan_en high with half of a batch sent and the host stalling, then a reset and a checked run."""
    env = PowerEnv(dut, 904)
    rng = random.Random(904)
    maker = FrameMaker(random.Random(904))
    sources = make_sources(env)

    async def body():
        await env.bring_up()
        probe = GateProbe(env)
        env.host.set_pause_generator(random_pause(rng, 0.6))
        queue_frames(env, sources, maker)
        while sum(len(source.records) for source in sources) > FRAMES_PER_PORT[env.num_ports] * env.num_ports // 2:
            await ClockCycles(dut.clk, 16)
        for source in sources:
            source.records.clear()
        await scan_window(env, probe, "scan with frames in flight")

        await reset_after_scan(env, "reset after the scan", qpns=QPNS)
        await check_idle_gating(env, probe, "idle after the scan and reset")
        await env.bring_up(reset=False)
        await checked_run(env, sources, maker, rng, "traffic after the scan")

    await watchdog(body(), 400000)
