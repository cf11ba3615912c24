import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import watchdog, regs
from kpmac import WIRE_OVERHEAD, wire_record
from kprate import (ACTED_KINDS, WIRE_100G, WIRE_25G, RateEnv, minimum_roce_plan, paused_share, port_mac,
                    watch_tx_pause)

SEED = 761
BURST_SEED = 762
FRAMES_PER_PORT = {1: 8192, 4: 2048}
MAX_TIME = 600
# PFC_RX_EN per port: every priority on port 0, a different part of them on the others
RX_ENABLES = (0xFF, 0x0F, 0xA5, 0x7E)
MAX_CYCLES = 200000
# control frames in runs of up to eight, and a PFC_RX_EN write to a random port every ENABLE_PERIOD cycles
BURST = (1, 8)
ENABLE_PERIOD = 1500


def max_run(records, kinds):
    """Longest run of frames of the kinds in a row on one port."""
    longest = run = 0
    port = None
    for record in records:
        if record.kind in kinds and record.port == port:
            run += 1
        elif record.kind in kinds:
            run = 1
        else:
            run = 0
        port = record.port
        longest = max(longest, run)
    return longest


def data_rate(env, records):
    """Offered Gb/s of the data frames, FCS included, over the wire time of every frame of the run."""
    starts = [start for start in env.driver.wire_start if start is not None]
    ends = [free for free in env.driver.wire_free if free is not None]
    cycles = float(max(ends) - min(starts))
    data_bytes = sum(len(record.wire) for record in records if record.kind in ("data", "tagged"))
    control_bytes = sum(len(record.wire) + WIRE_OVERHEAD for record in records
                        if record.kind not in ("data", "tagged"))
    return data_bytes * 8 / (cycles * 3), control_bytes, cycles


async def check_control_counts(env, controls, records):
    """Counters of every port against the counts that the frames sent give under the specification."""
    for port, control in enumerate(controls):
        data = sum(1 for record in records if record.port == port and record.kind in ("data", "tagged"))
        expected = {name: control.counts[name] for name in ("PFC_RX_FRAMES", "CTRL_DISCARD", "DROP_RUNT", "DROP_FCS")}
        expected["RX_FRAMES"] = data
        expected["ADMIT"] = data
        for prio in range(8):
            expected[f"PFC_RX_XOFF{prio}"] = control.xoff[prio]
        seen = {}
        for name, value in expected.items():
            seen[name] = await env.read64(regs.port_stat(port, name))
            if seen[name] != value:
                env.error(f"port {port} {name}: read {seen[name]}, {value} by the frames sent")
        env.log.info("port %d counters %s", port, seen)
    host = await env.read64(regs.global_stat("HOST_PKTS"))
    data = sum(1 for record in records if record.kind in ("data", "tagged"))
    if host != data:
        env.error(f"HOST_PKTS {host}, {data} data frames sent")


async def write_enables(env, rx, seed, writes):
    """A PFC_RX_EN write to a random port every ENABLE_PERIOD cycles while the MAC has frames to send."""
    rng = random.Random(seed)
    while any(feed.pending() for feed in env.feeds) or env.driver.busy() or not writes:
        await ClockCycles(env.dut.clk, ENABLE_PERIOD)
        port = rng.randrange(env.num_ports)
        value = rng.choice((0x00, 0xFF, rng.randint(0, 255)))
        await rx.write_enable(port, value)
        writes.append((port, value))


async def pfc_rx_rate(dut, seed, burst=(1, 1), enable_writes=False):
    num_ports = len(dut.mac_rx_tvalid)
    mac_w = len(dut.mac_rx_tdata) // num_ports
    wire = WIRE_100G if num_ports == 1 else WIRE_25G
    env = RateEnv(dut, seed, num_ports, mac_w, wire)
    rx = watch_tx_pause(env)
    plans, controls = minimum_roce_plan(num_ports, FRAMES_PER_PORT[num_ports], seed, max_time=MAX_TIME, burst=burst)
    writes = []

    async def body():
        await env.bring_up_rate()
        for port in range(num_ports):
            await rx.set_mac(port, port_mac(port))
            await rx.write_enable(port, RX_ENABLES[port])
        records = []
        for port, plan in enumerate(plans):
            for frame, fcs_error, kind in plan:
                record = wire_record(frame, port, fcs_error)
                record.kind = kind
                records.append(record)
                env.feeds[port].records.append(record)
        writer = cocotb.start_soon(write_enables(env, rx, seed, writes)) if enable_writes else None
        figures = await env.finish_rate(True)
        if writer is not None:
            await writer

        # every pause has run out by the bounds of the last loads
        await rx.wait_idle()
        for port in range(num_ports):
            paused = await rx.check_pause_register(port)
            if paused:
                env.error(f"port {port}: PFC_RX_PAUSE 0x{paused:02x} after every pause has run out")
        if int(dut.tx_pause.value):
            env.error(f"tx_pause 0x{int(dut.tx_pause.value):x} after every pause has run out")

        await check_control_counts(env, controls, records)
        offered, control_bytes, cycles = data_rate(env, records)
        kinds = {}
        for record in records:
            kinds[record.kind] = kinds.get(record.kind, 0) + 1
        acted = sum(1 for record in records if record.kind in ACTED_KINDS)
        longest = max_run(records, ACTED_KINDS)
        loads = len(rx.acted)
        rises = sum(len(bits) for port in rx.nic.rises for bits in port)
        env.report(f"KP{num_ports} minimum RoCEv2 frames with control frames", figures)
        env.log.info("data offered %.3f Gb/s over %.1f wire cycles, %d control bytes on the wire, frames by kind %s; "
                     "%d acted-on frames sent, at most %d in a row, %d loaded the timers; %d PFC_RX_EN writes in "
                     "traffic; tx_pause checked to cycle %d, %d rises, high in %.4f of the priority cycles, %d "
                     "violations", offered, cycles, control_bytes, kinds, acted, longest, loads, len(writes),
                     rx.nic.checked, rises, paused_share(rx, rx.nic.checked), rx.nic.violations)
        if loads != acted:
            env.error(f"{acted} acted-on frames sent, {loads} loaded the timer model")
        if not rises:
            env.error("no bit of tx_pause rose in the run")
        if enable_writes and not writes:
            env.error("no PFC_RX_EN write was made during the traffic")
        # The host window counts whole cycles and the wire window is exact, so with every frame delivered the host
        # keeps up when its window is at most one cycle longer.
        if figures["host_cycles"] > cycles + 1:
            env.error(f"host took {figures['delivered_gbps']:.3f} Gb/s over {figures['host_cycles']} cycles, data "
                      f"offered {offered:.3f} Gb/s over {cycles:.1f} cycles")
        env.check()

    await watchdog(body(), MAX_CYCLES)


@cocotb.test()
async def control_frames_at_line_rate(dut):
    """Minimum-size RoCEv2 frames at line rate on every port with PFC and other control frames among them."""
    await pfc_rx_rate(dut, SEED)


@cocotb.test()
async def control_bursts_with_enable_writes(dut):
    """The same traffic with control frames in runs of up to eight and PFC_RX_EN written during it."""
    await pfc_rx_rate(dut, BURST_SEED, burst=BURST, enable_writes=True)
