import math
import random

import cocotb
from cocotb.triggers import ClockCycles

from kpenv import packets, regs, watchdog
from kpmac import wire_record
from kprx import (ACTED, CONSUMED, DEFAULT_RATE, HIGH, MAX_TIME, PFC_DST, PRIOS, SETTLE, PfcRxEnv, accept_cycle,
                  control_frame, mac_string, pause_bounds, pause_frame, pfc_frame, quantum, stuck_window)

OWN_MAC = 0x02A1B2C3D400
OTHER_MAC = "02:a1:b2:c3:d4:ff"
DEFAULT_PRIO = 5


def beats(env, wire):
    return env.driver.beats(wire_record(wire, 0))


async def settle(env, cycles=2 * SETTLE):
    await ClockCycles(env.dut.clk, cycles)


async def run(env, body, max_cycles):
    await watchdog(body(), max_cycles)
    await env.finish_rx()


def last_port(env):
    return env.num_ports - 1


def pauses_once(env, port, prio, record, time, risen=False):
    """One rise (none when the bit was already high) and one fall of the bit after the frame, inside the bounds, as
    offsets from its cycle A."""
    accept = accept_cycle(record)
    rises = [cycle for cycle in env.nic.rises[port][prio] if cycle > accept]
    falls = [cycle for cycle in env.nic.falls[port][prio] if cycle > accept]
    high_end, low_from = env.rx.bounds(port, accept, time)
    if len(rises) != int(not risen) or len(falls) != 1:
        env.error(f"port {port} priority {prio}: {len(rises)} rises and {len(falls)} falls after cycle {accept}, "
                  f"{int(not risen)} and 1 expected")
        return None
    rise, fall = rises[0] if rises else None, falls[0]
    if rise is not None and high_end >= accept + SETTLE and rise > accept + SETTLE:
        env.error(f"port {port} priority {prio} rose in cycle A + {rise - accept}, after A + {SETTLE}")
    if fall <= high_end or fall > low_from:
        env.error(f"port {port} priority {prio} fell in cycle A + {fall - accept}, outside A + {high_end - accept + 1} "
                  f"to A + {low_from - accept}")
    return None if rise is None else rise - accept, fall - accept


@cocotb.test()
async def pause_and_resume_each_priority(dut):
    """One PFC frame per priority on every port, each bit high and low inside its bounds, PFC_RX_PAUSE read."""
    env = PfcRxEnv(dut, seed=801)

    async def body():
        await env.bring_up(enables=0xFF)
        for port in range(env.num_ports):
            records = []
            for prio in range(PRIOS):
                time = 200 + 10 * prio
                records.append((prio, time, env.queue(port, pfc_frame({prio: time}))))
            await env.wait_mac()
            await settle(env)
            seen = await env.rx.check_pause_register(port)
            if seen != 0xFF:
                env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x} with every priority paused")
            await env.rx.wait_idle(port)
            latencies = [pauses_once(env, port, prio, record, time) for prio, time, record in records]
            env.log.info("port %d: rise and fall as offsets from A: %s", port, latencies)
            seen = await env.rx.check_pause_register(port)
            if seen:
                env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x} after every pause ended")

    await run(env, body, 60000)


@cocotb.test()
async def class_enable_subsets(dut):
    """Vectors that select some priorities load only those timers; the others run on; bits 15:8 are ignored."""
    env = PfcRxEnv(dut, seed=802)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF)
        rng = random.Random(802)
        for enables in (0x55, 0xAA, 0x0F, 0xF0, 0x00, 0xFF00, 0x1FF, 0x81, 0x3C):
            times = [rng.randint(20, 160) for _ in range(PRIOS)]
            env.queue(port, pfc_frame(times, enables=enables))
            await env.wait_mac()
            await settle(env, rng.randint(5, 60))
        await env.rx.wait_idle(port)

        # timers run for priorities outside PFC_RX_EN without pausing them
        await env.rx.write_enable(port, 0x3C)
        env.queue(port, pfc_frame([90] * PRIOS))
        await env.wait_mac()
        await settle(env)
        seen = await env.rx.check_pause_register(port)
        if seen != 0x3C:
            env.error(f"PFC_RX_PAUSE reads 0x{seen:02x} with PFC_RX_EN 0x3C and every timer running")
        await env.rx.wait_idle(port)

    await run(env, body, 40000)


@cocotb.test()
async def time_zero_releases(dut):
    """A time of 0 ends a running pause within 8 cycles, keeps an idle priority low and is not an XOFF."""
    env = PfcRxEnv(dut, seed=803)
    port = 0

    async def body():
        await env.bring_up(enables=0xFF)
        env.queue(port, pfc_frame({2: 3000, 6: 3000}))
        await env.wait_mac()
        await settle(env, 100)
        release = env.queue(port, pfc_frame({2: 0, 3: 0, 5: 40}))
        await env.wait_mac()
        await settle(env, 3 * SETTLE)
        accept = accept_cycle(release)
        falls = [cycle for cycle in env.nic.falls[port][2] if cycle > accept]
        if not falls:
            env.error("priority 2 never fell after its time of 0")
        else:
            env.log.info("time 0 released priority 2 in cycle A + %d", falls[0] - accept)
        if env.nic.rises[port][3]:
            env.error("priority 3 rose on a time of 0")
        # priority 6 runs on untouched
        if not env.nic.bit(port, 6):
            env.error("priority 6 fell when a frame that did not select it released priority 2")
        env.queue(port, pfc_frame({6: 0}))
        await env.wait_mac()
        await env.rx.wait_idle(port)

    await run(env, body, 40000)


async def one_time(dut, seed, prio, time, max_cycles):
    env = PfcRxEnv(dut, seed=seed)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF)
        record = env.queue(port, pfc_frame({prio: time}))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        accept = accept_cycle(record)
        high_end, low_from = env.rx.bounds(port, accept, time)
        rises = env.nic.rises[port][prio]
        falls = env.nic.falls[port][prio]
        rate = env.rx.timers.rate[port]
        shown = f"time 0x{time:04x} at rate {rate} (quantum {float(quantum(rate)):.4f} cycles)"
        if not rises:
            if high_end >= accept + SETTLE:
                env.error(f"{shown}: tx_pause never rose")
            env.log.info("%s: no rise, bounds allow none, low from A + %d", shown, low_from - accept)
            return
        env.log.info("%s: rose at A + %d, fell at A + %s; high required to A + %d, low from A + %d", shown,
                     rises[0] - accept, falls[0] - accept if falls else "never", high_end - accept,
                     low_from - accept)
        pauses_once(env, port, prio, record, time)

    await run(env, body, max_cycles)


@cocotb.test()
async def time_one(dut):
    """Time 1 at the build's reset rate, measured against both bounds."""
    await one_time(dut, 804, 0, 1, 20000)


@cocotb.test()
async def time_max(dut):
    """Time 0xFFFF at the build's reset rate, measured against both bounds (447,385 cycles in KP4)."""
    rate = DEFAULT_RATE[len(dut.mac_rx_tvalid)]
    cycles = math.ceil((MAX_TIME + 1) * quantum(rate)) + 20000
    await one_time(dut, 805, 7, MAX_TIME, cycles)


@cocotb.test()
async def refresh_before_expiry(dut):
    """A frame that reloads a running timer keeps the bit high and sets the end by its own time, longer or shorter."""
    env = PfcRxEnv(dut, seed=806)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF)
        for second in (100, 10):
            first = env.queue(port, pfc_frame({4: 100}))
            await env.wait_mac()
            half = math.floor(50 * quantum(env.rx.timers.rate[port]))
            await settle(env, half)
            reload = env.queue(port, pfc_frame({4: second}))
            await env.wait_mac()
            await env.rx.wait_idle(port)
            rises = [cycle for cycle in env.nic.rises[port][4] if cycle > accept_cycle(first)]
            if len(rises) != 1:
                env.error(f"priority 4 rose {len(rises)} times over a reload with time {second}")
            offsets = pauses_once(env, port, 4, reload, second, risen=True)
            env.log.info("reload with time %d at A0 + %d: fell at A + %s", second,
                         accept_cycle(reload) - accept_cycle(first), offsets and offsets[1])

    await run(env, body, 40000)


@cocotb.test()
async def back_to_back_control(dut):
    """64-byte PFC frames at the full beat rate, alone and between data frames, every one acted on."""
    env = PfcRxEnv(dut, seed=807)
    port = 0

    async def body():
        await env.bring_up(enables=0xFF)
        rng = random.Random(807)
        for _ in range(48):
            times = [rng.choice([0, rng.randint(1, 120)]) for _ in range(PRIOS)]
            env.queue(port, pfc_frame(times, enables=rng.randint(0, 0xFF)))
        await env.wait_mac()
        wanted = beats(env, pfc_frame({}))
        accepts = [accept for _port, accept, _control in env.rx.acted]
        spacing = {b - a for a, b in zip(accepts, accepts[1:])}
        if spacing != {wanted}:
            env.error(f"frames were not taken back to back: spacings {sorted(spacing)}, {wanted} expected")
        await env.rx.wait_idle(port)

        # control frames between data frames
        for index in range(24):
            env.queue(port, packets.udp_sized(rng.randint(60, 300), seed=index))
            times = [rng.randint(0, 80) for _ in range(PRIOS)]
            env.queue(port, pfc_frame(times, enables=rng.randint(1, 0xFF)))
            if index % 3 == 0:
                env.queue(port, pause_frame(rng.randint(0, 0xFFFF)))
        await env.wait_mac()
        await env.rx.wait_idle(port)

    await run(env, body, 40000)


@cocotb.test()
async def events_beside_running_pause(dut):
    """Design review row P1: one priority's events back to back do not move another priority's end."""
    env = PfcRxEnv(dut, seed=808)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF)
        held = env.queue(port, pfc_frame({5: 100}))
        rng = random.Random(808)
        duration = math.ceil(101 * quantum(env.rx.timers.rate[port])) + 2 * SETTLE
        count = duration // beats(env, pfc_frame({})) + 1
        for _ in range(count):
            env.queue(port, pfc_frame({2: rng.randint(0, 30)}))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        offsets = pauses_once(env, port, 5, held, 100)
        env.log.info("priority 5 beside %d events of priority 2: rose and fell at %s", count, offsets)

    await run(env, body, 40000)


@cocotb.test()
async def destination_addresses(dut):
    """Design review row P2: the PFC address and the port's own address act, a third address is consumed."""
    env = PfcRxEnv(dut, seed=809)

    async def body():
        await env.bring_up(enables=0xFF)
        for port in range(env.num_ports):
            own = OWN_MAC + port
            await env.rx.set_mac(port, own)
            for dst, prio in (("01:80:c2:00:00:01", 1), (mac_string(own), 3), (OTHER_MAC, 6),
                              (mac_string(own ^ (1 << 40)), 7)):
                env.queue(port, pfc_frame({prio: 60}, dst=dst))
            await env.wait_mac()
            await env.rx.wait_idle(port)
            for prio, acted in ((1, True), (3, True), (6, False), (7, False)):
                if bool(env.nic.rises[port][prio]) != acted:
                    wrong = "no pause" if acted else "a pause from a frame to another address"
                    env.error(f"port {port} priority {prio}: {wrong}")

    await run(env, body, 40000)


@cocotb.test()
async def own_address_zero(dut):
    """MAC_HI and MAC_LO at zero match no frame, so a PFC frame to 00-00-00-00-00-00 is consumed before an address
    is written, after it and after zero is written back; a frame to the written address is acted on."""
    env = PfcRxEnv(dut, seed=821)
    zero = mac_string(0)

    def expect_class(record, kind, label):
        seen = getattr(record.outcome.control, "kind", None)
        if seen != kind:
            env.error(f"{label}: the model takes class {seen}, {kind} expected")

    async def frames(port, cases, label):
        """Frames of one priority each, then the rises of those priorities against the classes."""
        records = []
        for dst, prio, kind in cases:
            records.append((prio, kind, env.queue(port, pfc_frame({prio: 60}, dst=dst))))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        for prio, kind, record in records:
            expect_class(record, kind, f"port {port} {label}, priority {prio}")
            rises = [cycle for cycle in env.nic.rises[port][prio] if cycle > accept_cycle(record)]
            if bool(rises) != (kind == ACTED):
                wrong = "a pause from a frame to a consumed address" if rises else "no pause"
                env.error(f"port {port} {label}, priority {prio}: {wrong}")
        await env.check_counters()

    async def body():
        await env.bring_up(enables=0xFF)

        # reset address
        for port in range(env.num_ports):
            await frames(port, ((zero, 2, CONSUMED), (zero, 4, CONSUMED), (PFC_DST, 6, ACTED)), "before a write")
            if any(env.nic.rises[port][prio] for prio in (2, 4)):
                env.error(f"port {port}: tx_pause rose for a frame to the zero address")

        # a written address, then zero written back
        for port in range(env.num_ports):
            own = OWN_MAC + port
            await env.rx.set_mac(port, own)
            await frames(port, ((zero, 1, CONSUMED), (mac_string(own), 3, ACTED)), "after a write")
            for other in range(port + 1, env.num_ports):
                await frames(other, ((zero, 5, CONSUMED),), f"while port {port} has an address")
            await env.rx.set_mac(port, 0)
            await frames(port, ((zero, 7, CONSUMED), (mac_string(own), 0, CONSUMED)), "after zero written back")
            await env.rx.set_mac(port, own)

    await run(env, body, 100000)


@cocotb.test()
async def control_frame_rows(dut):
    """FCS error, runt, 68 bytes, another opcode and 802.3x PAUSE each counted without a pause; a tagged 0x8808
    frame is delivered to the host on the default priority."""
    env = PfcRxEnv(dut, seed=810)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF, port_regs={regs.P_CFG: DEFAULT_PRIO << 1})
        times = {prio: 50 for prio in range(PRIOS)}
        cases = (
            ("FCS error", pfc_frame(times, bad_fcs=True), True),
            ("runt of 60 bytes", pfc_frame(times, length=60), False),
            ("runt with an FCS error", pfc_frame(times, length=63, bad_fcs=True), True),
            ("68 bytes", pfc_frame(times, length=68), False),
            ("opcode 0x0102", pfc_frame(times, opcode=0x0102), False),
            ("802.3x PAUSE", pause_frame(0xFFFF), False),
            ("opcode 0x0001 to the port", pause_frame(0x100, dst=mac_string(OWN_MAC)), False),
            ("other control opcode", control_frame(0x0003, b"\x00" * 8), False),
            ("long control frame", control_frame(0x0101, b"\x00\xff" + b"\x01\x00" * 8, length=200), False),
            ("tagged", pfc_frame(times, tag=(3, 12)), False),
        )
        await env.rx.set_mac(port, OWN_MAC)
        record = None
        for name, wire, fcs_error in cases:
            record = env.queue(port, wire, fcs_error=fcs_error)
            await env.wait_mac()
            await settle(env, 3 * SETTLE)
            env.log.info("%s: model %s", name, record.outcome.reason)
            if any(env.nic.rises[port]):
                env.error(f"{name}: tx_pause 0x{env.nic.port_bits(port):02x} rose")
            await env.check_counters()
        if not record.outcome.forwarded or record.outcome.meta.qprio != DEFAULT_PRIO:
            env.error(f"the model does not deliver the tagged frame on priority {DEFAULT_PRIO}")

        # the same rows with the port disabled, where a data frame is discarded without a count
        all_ports = (1 << env.num_ports) - 1
        await env.enable(all_ports & ~(1 << port))
        acted = env.queue(port, pfc_frame({2: 40}))
        for wire, fcs_error in ((pfc_frame(times, length=60), False), (pfc_frame(times), True),
                                (pause_frame(7), False), (packets.with_fcs(packets.udp_sized(100)), False),
                                (pfc_frame(times, tag=(3, 12)), False)):
            env.queue(port, wire, fcs_error=fcs_error)
        await env.wait_mac()
        await env.rx.wait_idle(port)
        pauses_once(env, port, 2, acted, 40)
        await env.check_counters()
        await env.enable(all_ports)

    await run(env, body, 60000)


@cocotb.test()
async def enable_cleared_mid_pause(dut):
    """PFC_RX_EN cleared in a pause releases the priority, set again while the timer runs pauses it again."""
    env = PfcRxEnv(dut, seed=811)
    port = 0

    async def body():
        await env.bring_up(enables=0xFF)
        record = env.queue(port, pfc_frame({4: 600, 1: 600}))
        await env.wait_mac()
        await settle(env, 50)
        cleared = await env.rx.write_enable(port, 0xEF)
        await settle(env, 60)
        falls = [cycle for cycle in env.nic.falls[port][4] if cycle > accept_cycle(record)]
        if falls:
            env.log.info("PFC_RX_EN cleared: bit fell in cycle bvalid + %d", falls[0] - cleared)
        if not env.nic.bit(port, 1):
            env.error("priority 1 fell when only priority 4 was disabled")
        seen = await env.rx.check_pause_register(port)
        if seen != 0x02:
            env.error(f"PFC_RX_PAUSE reads 0x{seen:02x}, 0x02 expected")
        restored = await env.rx.write_enable(port, 0xFF)
        await settle(env, 2 * SETTLE)
        rises = [cycle for cycle in env.nic.rises[port][4] if cycle > restored - SETTLE]
        if rises:
            env.log.info("PFC_RX_EN set again: bit rose in cycle bvalid + %d", rises[0] - restored)
        await env.rx.wait_idle(port)

    await run(env, body, 40000)


@cocotb.test()
async def load_at_expiry(dut):
    """A reload swept over the cycles around the expiry: the new bounds hold, and the bit never dips while the
    reload's cycle A is no later than the last cycle the old pause must be high.

    The expiry is the model's, the first cycle after A0 + T x Q of the first load. The reload reaches tx_pause
    in its own cycle A plus the rise latency of the first load of the round."""
    env = PfcRxEnv(dut, seed=812)
    port = last_port(env)
    prio = 6
    time = 20

    async def body():
        await env.bring_up(enables=0xFF)
        q = quantum(env.rx.timers.rate[port])
        frame_beats = beats(env, pfc_frame({}))
        expiry_delay = env.rx.bounds(port, 0, time)[0] + 1

        # the rise latency of a lone load, to aim the sweep
        first = env.queue(port, pfc_frame({prio: time}))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        aim = pauses_once(env, port, prio, first, time)
        if aim is None:
            return
        rise_delay = aim[0]

        table = []

        async def sweep_round(offset):
            """One reload; returns the model's expiry and the cycle the reload reaches tx_pause, from A0."""
            start = env.edge_index() + 20
            first = env.queue(port, pfc_frame({prio: time}), not_before=start)
            target = start + frame_beats + expiry_delay - rise_delay + offset
            reload = env.queue(port, pfc_frame({prio: time}), not_before=target - frame_beats)
            await env.wait_mac()
            await env.rx.wait_idle(port)
            a0, a1 = accept_cycle(first), accept_cycle(reload)
            expiry = env.rx.bounds(port, a0, time)[0] + 1
            rises = [c for c in env.nic.rises[port][prio] if c > a0]
            falls = [c for c in env.nic.falls[port][prio] if c > a0]
            if not rises or not falls:
                env.error(f"offset {offset}: priority {prio} did not pause")
                return None
            dip = rises[1] - falls[0] if len(rises) > 1 and len(falls) > 1 else 0
            reach = a1 + rises[0] - a0
            table.append((a1 - a0, expiry - a0, reach - a0, dip))
            if a1 < expiry and dip:
                env.error(f"reload at A0 + {a1 - a0}: priority {prio} dipped for {dip} cycles although the reload "
                          f"came before the expiry at A0 + {expiry - a0}")
            if dip > max(reach - expiry, 0):
                env.error(f"reload at A0 + {a1 - a0}: priority {prio} dipped for {dip} cycles, longer than the "
                          f"{reach - expiry} between the expiry and the reload")
            return expiry - a0, reach - a0

        spread = math.ceil(q) + 4
        results = [await sweep_round(offset) for offset in range(-spread, spread + 1)]
        if not any(result and result[0] == result[1] for result in results):
            env.error("no round put the reload's arrival at tx_pause in the cycle of the model's expiry")
        env.log.info("sweep (reload at A0 +, expiry at A0 +, reload reaches at A0 +, dip): %s", table)

    await run(env, body, 60000)


@cocotb.test()
async def stuck_watch(dut):
    """A pause past PFC_RX_LIMIT sets its PFC_RX_STUCK bit and the interrupt once, inside the bound; the W1C
    holds until the priority is released and stuck again; a shorter pause and a limit of 0 never set it."""
    env = PfcRxEnv(dut, seed=813)
    port = last_port(env)
    tick_div = 24
    limit = 6
    prio = 3
    status_addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)

    async def status():
        return await env.read(status_addr)

    async def stuck_pause(q):
        record = env.queue(port, pfc_frame({prio: math.ceil(4 * limit * tick_div / q)}))
        # irq follows INT_STATUS one cycle later, so the status bit is high from the cycle that ends at its edge
        task = cocotb.start_soon(env.irq_rise())
        await env.wait_mac()
        seen = await task
        rise = [c for c in env.nic.rises[port][prio] if c > accept_cycle(record)]
        if not rise:
            env.error("priority 3 never rose")
            return None
        earliest, latest = stuck_window(rise[0], limit, tick_div)
        env.log.info("stuck set in cycle rise + %d, bound %d to %d", seen - rise[0], earliest - rise[0],
                     latest - rise[0])
        if not earliest <= seen <= latest:
            env.error(f"PFC_RX_STUCK set in cycle {seen}, outside {earliest} to {latest}")
        env.model.pfc_rx_stuck(port, prio)
        return record

    async def body():
        await env.bring_up(enables=0xFF, port_regs={regs.P_PFC_RX_LIMIT: limit},
                           global_regs={regs.TICK_DIV: tick_div, regs.INT_ENABLE: 1 << regs.INT_PFC_RX_STUCK})
        q = quantum(env.rx.timers.rate[port])

        # shorter than the limit
        env.queue(port, pfc_frame({prio: max(math.floor((limit - 1) * tick_div / q) - 4, 1)}))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        if await status() or int(dut.irq.value):
            env.error("a pause shorter than PFC_RX_LIMIT set PFC_RX_STUCK")

        # past it
        if await stuck_pause(q) is None:
            return
        if await status() != 1 << prio:
            env.error("PFC_RX_STUCK does not show priority 3")
        if not await env.read(regs.INT_STATUS) >> regs.INT_PFC_RX_STUCK & 1:
            env.error("INT_STATUS lacks PFC_RX_STUCK")
        await env.write(status_addr, 1 << prio)
        await settle(env, (limit + 3) * tick_div)
        if await status():
            env.error("PFC_RX_STUCK set again within one unbroken pause")
        await env.write(regs.INT_STATUS, 1 << regs.INT_PFC_RX_STUCK)
        await settle(env, 4)
        if int(dut.irq.value):
            env.error("irq high after INT_STATUS was cleared")
        await env.rx.wait_idle(port)
        if await status():
            env.error("PFC_RX_STUCK set by a pause that ended")

        # released and stuck again
        if await stuck_pause(q) is None:
            return
        await env.write(status_addr, 1 << prio)
        await env.write(regs.INT_STATUS, 1 << regs.INT_PFC_RX_STUCK)
        await env.rx.wait_idle(port)

        # a limit of 0 turns the watch off
        await env.write(regs.port_reg(port, regs.P_PFC_RX_LIMIT), 0)
        env.queue(port, pfc_frame({prio: math.ceil(4 * limit * tick_div / q)}))
        await env.wait_mac()
        await env.rx.wait_idle(port)
        if await status() or await env.read(regs.INT_STATUS):
            env.error("PFC_RX_LIMIT of 0 still set PFC_RX_STUCK")
        await env.write(regs.INT_ENABLE, 0)

    await run(env, body, 60000)


@cocotb.test()
async def stuck_watch_tick_and_limit(dut):
    """Review row P9: a TICK_DIV of 0 ticks in every cycle, so the stuck window counts it as 1, and a
    PFC_RX_LIMIT written in mid-pause below the ticks already counted sets PFC_RX_STUCK at the next tick."""
    env = PfcRxEnv(dut, seed=820)
    port = last_port(env)
    prio = 5
    status_addr = regs.port_reg(port, regs.P_PFC_RX_STUCK)
    limit_addr = regs.port_reg(port, regs.P_PFC_RX_LIMIT)

    def rises(record):
        return [c for c in env.nic.rises[port][prio] if c > accept_cycle(record)]

    def first_rise(record):
        rise = rises(record)
        if not rise:
            env.error(f"priority {prio} never rose")
            return None
        return rise[0]

    async def clear():
        await env.rx.wait_idle(port)
        await env.write(status_addr, 1 << prio)
        await env.write(regs.INT_STATUS, 1 << regs.INT_PFC_RX_STUCK)
        await settle(env, 4)
        if await env.read(status_addr) or int(dut.irq.value):
            env.error("PFC_RX_STUCK or irq still set after the pause ended and both were cleared")

    async def body():
        limit = 40
        await env.bring_up(enables=0xFF, port_regs={regs.P_PFC_RX_LIMIT: limit},
                           global_regs={regs.TICK_DIV: 0, regs.INT_ENABLE: 1 << regs.INT_PFC_RX_STUCK})
        q = quantum(env.rx.timers.rate[port])

        # a TICK_DIV of 0
        task = cocotb.start_soon(env.irq_rise())
        record = env.queue(port, pfc_frame({prio: math.ceil(4 * limit / q) + 4}))
        await env.wait_mac()
        seen = await task
        rise = first_rise(record)
        if rise is None:
            return
        earliest, latest = stuck_window(rise, limit, 1)
        env.log.info("TICK_DIV 0: stuck set in cycle rise + %d, bound %d to %d", seen - rise, earliest - rise,
                     latest - rise)
        if not earliest <= seen <= latest:
            env.error(f"PFC_RX_STUCK with TICK_DIV 0 set in cycle {seen}, outside {earliest} to {latest}")
        env.model.pfc_rx_stuck(port, prio)
        await clear()

        # a limit written in mid-pause, below the ticks counted since the rise
        tick_div = 24
        await env.write(regs.TICK_DIV, tick_div)
        await env.write(limit_addr, 0)
        record = env.queue(port, pfc_frame({prio: math.ceil(40 * tick_div / q)}))
        await env.wait_mac()
        while not rises(record) and env.edge_index() < accept_cycle(record) + 2 * SETTLE:
            await settle(env, 1)
        rise = first_rise(record)
        if rise is None:
            return
        await settle(env, max(rise + 12 * tick_div - env.edge_index(), 1))
        if await env.read(status_addr) or int(dut.irq.value):
            env.error("PFC_RX_STUCK set with PFC_RX_LIMIT of 0")
        task = cocotb.start_soon(env.irq_rise())
        issued = env.edge_index()
        await env.write(limit_addr, 2)
        written = env.edge_index()
        seen = await task
        env.log.info("limit written in mid-pause: stuck set %d cycles after the write returned, bound %d",
                     seen - written, tick_div + SETTLE)
        if not issued <= seen <= written + tick_div + SETTLE:
            env.error(f"PFC_RX_STUCK set in cycle {seen} for a limit written from cycle {issued} to {written}, "
                      f"not by the next tick")
        env.model.pfc_rx_stuck(port, prio)
        await clear()
        await env.write(regs.INT_ENABLE, 0)

    await run(env, body, 60000)


def reset_rate(env):
    return DEFAULT_RATE[env.num_ports]


def time_for(cycles, rate):
    """Pause time that lasts about cycles at rate."""
    return max(round(cycles / quantum(rate)), 1)


async def read_rate(env, port):
    """PFC_RX_RATE of the port read back against the model's stored value."""
    addr = regs.port_reg(port, regs.P_PFC_RX_RATE)
    seen = await env.read(addr)
    if seen != env.model.regs[addr]:
        env.error(f"PFC_RX_RATE of port {port} reads {seen}, {env.model.regs[addr]} expected")
    return seen


async def check_paused(env, port, prios, margin=40):
    """PFC_RX_PAUSE of the port, with the bits that the model holds high over the read required in it."""
    cycle = env.edge_index()
    timers = env.rx.timers
    must = 0
    for prio in prios:
        if timers.expect(port, prio, cycle + 1) == HIGH and timers.expect(port, prio, cycle + margin) == HIGH:
            must |= 1 << prio
    wanted = sum(1 << prio for prio in prios)
    if must != wanted:
        env.error(f"port {port}: the read of PFC_RX_PAUSE is not inside the pause of the bits 0x{wanted ^ must:02x}")
    seen = await env.rx.check_pause_register(port)
    if seen & must != must:
        env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x} where the bits 0x{must:02x} must be high")
    return seen


async def rate_in_pause(dut, seed, start, steps, length=600, prio=3, max_cycles=40000):
    """One pause of about length cycles at rate start, and the rate written at each (cycles after A, value) of
    steps while it runs; the bounds come from the rate schedule."""
    env = PfcRxEnv(dut, seed=seed)
    port = last_port(env)

    async def body():
        await env.bring_up(enables=0xFF)
        start_rate = start(env)
        if start_rate != reset_rate(env):
            await env.rx.write_rate(port, start_rate)
        time = time_for(length, start_rate)
        record = env.queue(port, pfc_frame({prio: time}))
        await env.wait_mac()
        accept = accept_cycle(record)
        written = []
        for delay, value in steps:
            value = value(env) if callable(value) else value
            wait = accept + delay - env.edge_index()
            if wait > 0:
                await ClockCycles(dut.clk, wait)
            bvalid = await env.rx.write_rate(port, value)
            written.append((bvalid - accept, value, await read_rate(env, port)))
            await check_paused(env, port, [prio], margin=20)
        await env.rx.wait_idle(port, limit=max_cycles)
        offsets = pauses_once(env, port, prio, record, time)
        high_end, low_from = env.rx.bounds(port, accept, time)
        env.log.info("time %d from rate %d, writes (bvalid at A +, written, read): %s; rose and fell at A + %s, high "
                     "required to A + %d, low from A + %d", time, start_rate, written, offsets, high_end - accept,
                     low_from - accept)
        if await env.rx.check_pause_register(port):
            env.error(f"PFC_RX_PAUSE of port {port} not 0 after the pause")
        await env.rx.write_rate(port, reset_rate(env))
        if await read_rate(env, port) != reset_rate(env):
            env.error("PFC_RX_RATE did not take the reset value back")

    await run(env, body, max_cycles)


def doubled_start(env):
    """The reset value, or half of it where twice that does not fit the 17-bit field (KP1)."""
    rate = reset_rate(env)
    return rate if 2 * rate <= 0x1FFFF else rate // 2


@cocotb.test()
async def rate_doubled_in_pause(dut):
    """PFC_RX_RATE written to twice its value 150 cycles into a pause of 600: the rest runs at double pace."""
    await rate_in_pause(dut, 814, doubled_start, [(150, lambda env: 2 * doubled_start(env))])


@cocotb.test()
async def rate_quartered_in_pause(dut):
    """PFC_RX_RATE written to a quarter of the reset value 150 cycles into a pause of 600."""
    await rate_in_pause(dut, 815, reset_rate, [(150, lambda env: reset_rate(env) // 4)])


@cocotb.test()
async def rate_minimum_in_pause(dut):
    """A written 0 is stored as 1 and almost stops the timers; the reset value written back resumes them."""
    await rate_in_pause(dut, 816, reset_rate, [(150, 0), (1150, reset_rate)])


@cocotb.test()
async def rate_back_to_reset_in_pause(dut):
    """A pause that starts at a quarter of the reset value, with the reset value written back in its middle,
    then the field's largest value."""
    await rate_in_pause(dut, 817, lambda env: reset_rate(env) // 4, [(150, reset_rate), (250, 0x1FFFF)],
                        length=2400)


@cocotb.test()
async def rate_per_port_in_pause(dut):
    """A rate write on one port moves the timers of that port only; the other port's pause runs at its own rate.
    In KP1 the write moves two priorities of the one port."""
    env = PfcRxEnv(dut, seed=818)
    port = last_port(env)
    other = 0

    async def body():
        await env.bring_up(enables=0xFF)
        if other != port:
            await env.rx.write_rate(other, reset_rate(env) * 2)
        cases = [(port, 2), (other, 5)]
        records = []
        for index, prio in cases:
            time = time_for(600, env.rx.timers.rate[index])
            records.append((index, prio, time, env.queue(index, pfc_frame({prio: time}))))
        await env.wait_mac()
        await settle(env, 150)
        bvalid = await env.rx.write_rate(port, reset_rate(env) // 4)
        await read_rate(env, port)
        if other != port:
            await read_rate(env, other)
        for index, prio in cases:
            await check_paused(env, index, [prio])
        await env.rx.wait_idle(limit=20000)
        for index, prio, time, record in records:
            offsets = pauses_once(env, index, prio, record, time)
            env.log.info("port %d priority %d, time %d, rate write at bvalid %d: rose and fell at A + %s", index,
                         prio, time, bvalid - accept_cycle(record), offsets)
        if other != port:
            _index, _prio, time, record = records[1]
            accept = accept_cycle(record)
            if env.rx.bounds(other, accept, time) != pause_bounds(accept, time, reset_rate(env) * 2):
                env.error(f"the write on port {port} reached the rate schedule of port {other}")
        for index in {port, other}:
            if await env.rx.check_pause_register(index):
                env.error(f"PFC_RX_PAUSE of port {index} not 0 after the pauses")

    await run(env, body, 40000)


@cocotb.test()
async def rate_write_at_last_beat(dut):
    """PFC_RX_RATE written so that its bvalid rises in each cycle from 10 before to 10 after the cycle in which
    the last beat of a PFC frame is accepted, alternately to a quarter of the reset value and back."""
    env = PfcRxEnv(dut, seed=819)
    port = last_port(env)
    prio = 1
    span = 10

    async def body():
        await env.bring_up(enables=0xFF)
        rates = (reset_rate(env) // 4, reset_rate(env))
        time = time_for(100, reset_rate(env))
        frame_beats = beats(env, pfc_frame({}))

        # the write's latency from issue to bvalid with the bus idle
        issued = env.edge_index() + 1
        latency = await env.rx.write_rate(port, rates[1]) - issued

        seen = []
        correction = 0
        # the first round also measures how far the aim is off
        for round_index, offset in enumerate(range(-span - 1, span + 1)):
            value = rates[round_index % 2]
            start = env.edge_index() + 30
            record = env.queue(port, pfc_frame({prio: time}), not_before=start)
            aim = start + frame_beats - 1 + offset - latency - correction
            await ClockCycles(dut.clk, max(aim - env.edge_index() - 1, 1))
            bvalid = await env.rx.write_rate(port, value)
            await env.wait_mac()
            accept = accept_cycle(record)
            correction += bvalid - accept - offset
            seen.append(bvalid - accept)
            await read_rate(env, port)
            if accept + SETTLE >= env.edge_index():
                await ClockCycles(dut.clk, accept + SETTLE + 1 - env.edge_index())
            await check_paused(env, port, [prio], margin=20)
            await env.rx.wait_idle(port, limit=5000)
            pauses_once(env, port, prio, record, time)
        env.log.info("write latency %d cycles, bvalid at A + %s", latency, seen)
        missing = sorted(set(range(-span, span + 1)) - set(seen))
        if missing:
            env.error(f"no write had its bvalid at A + {missing}")
        await env.rx.write_rate(port, reset_rate(env))

    await run(env, body, 40000)


@cocotb.test()
async def rate_two_writes_in_pause(dut):
    """Review row P6: a time of 1, PFC_RX_RATE written to 1 with its bvalid in cycle A + 2, and written back to the
    reset value with its bvalid a few cycles before the last cycle that must be high."""
    env = PfcRxEnv(dut, seed=822)
    port = last_port(env)
    prio = 2
    time = 1
    tries = 4

    async def aimed_write(value, target, correction):
        """A rate write issued so that its bvalid rises in cycle target, given the write's latency."""
        wait = target - correction - 1 - env.edge_index()
        if wait > 0:
            await ClockCycles(dut.clk, wait)
        return await env.rx.write_rate(port, value)

    async def body():
        await env.bring_up(enables=0xFF)
        rate = reset_rate(env)
        frame_beats = beats(env, pfc_frame({}))
        issued = env.edge_index() + 1
        latency = await env.rx.write_rate(port, rate) - issued
        # the cycle of the last beat after not_before, measured in the first round
        accept_delay = frame_beats
        table = []
        for before_end in (3, 1):
            for attempt in range(tries):
                start = env.edge_index() + 30
                record = env.queue(port, pfc_frame({prio: time}), not_before=start)
                dropped = await aimed_write(1, start + accept_delay + 2, latency)
                await env.wait_mac()
                accept = accept_cycle(record)
                accept_delay = accept - start
                if dropped == accept + 2:
                    break
                env.log.info("rate write at A + %d, aimed at A + 2; tried again", dropped - accept)
                await env.rx.write_rate(port, rate)
                await env.rx.wait_idle(port)
            else:
                env.error(f"no rate write had its bvalid in cycle A + 2 in {tries} tries")
                return
            high_end = env.rx.bounds(port, accept, time)[0]
            raised = await aimed_write(rate, high_end - before_end, latency)
            if raised != high_end - before_end:
                env.error(f"the second rate write had its bvalid in cycle {raised}, {high_end - before_end} aimed")
            await env.rx.wait_idle(port)
            offsets = pauses_once(env, port, prio, record, time)
            high_end, low_from = env.rx.bounds(port, accept, time)
            table.append((raised - accept, high_end - accept, low_from - accept, offsets))
            if await env.rx.check_pause_register(port):
                env.error(f"PFC_RX_PAUSE of port {port} not 0 after the pause")
        env.log.info("rate back to %d at A +, high required to A +, low from A +, rose and fell at A +: %s", rate,
                     table)

    await run(env, body, 400000)
