import math
import random

import cocotb

from pfc_rx_bench import PRIOS, QUANTUM, RATE_KP1, RATE_KP4, STUCK_STATUS_LAG, PfcRxBench

# cycles after the last bound of a run before it is checked
SETTLE = 12


async def start(dut):
    bench = PfcRxBench(dut)
    await bench.start()
    return bench


def span(bench, events):
    """The last edge at which any of the events still bounds a timer, plus settling."""
    last = bench.cycle
    for event in events:
        for prio in range(PRIOS):
            if (event.enable >> prio) & 1:
                last = max(last, event.bounds(prio)[1])
    return last + SETTLE


async def idle_check(bench):
    """Every port idle: no pause and pr_busy low."""
    await bench.wait(2)
    k = bench.cycle
    assert bench.pause_trace[k] == 0, f"tx_pause {bench.pause_trace[k]:#x} with every timer expired"
    assert bench.busy_trace[k] == 0, f"pr_busy {bench.busy_trace[k]:#x} with every timer expired"


async def run_times(bench, times_list, ports=None):
    ports = range(bench.num_ports) if ports is None else ports
    for times in times_list:
        await bench.wait(random.randint(0, 9))
        events = [bench.send(port, 0xFF, times) for port in ports]
        await bench.until(span(bench, events))
        await idle_check(bench)
    bench.check()


@cocotb.test()
async def small_times_default_rate(dut):
    bench = await start(dut)
    times_list = [[0, 1, 2, 3, 4, 5, 9, 30]] * 6 + [[1] * PRIOS] * 4 + [[7, 0, 6, 0, 5, 0, 4, 0]] * 2
    await run_times(bench, times_list)


@cocotb.test()
async def max_time_both_default_rates(dut):
    bench = await start(dut)
    for rate in (RATE_KP1, RATE_KP4):
        bench.rate = [rate] * bench.num_ports
        await run_times(bench, [[0xFFFF, 0, 1, 0xFFFE, 2, 0x8000, 0xFFFF, 100]])


@cocotb.test()
async def fast_and_odd_rates(dut):
    bench = await start(dut)
    for rate in (131071, 65536, 100000, 43691, 2500):
        bench.rate = [rate] * bench.num_ports
        times = [[0, 1, 2, 3, 5, 8, 13, 21]] * 4 if rate > 10000 else [[0, 1, 2, 0, 1, 2, 1, 0]]
        await run_times(bench, times)
    bench.rate = [131071] * bench.num_ports
    await run_times(bench, [[0xFFFF, 1, 0, 0xFFFF, 3, 0, 2, 0xFFFF]])


@cocotb.test()
async def per_port_rates(dut):
    bench = await start(dut)
    rates = [RATE_KP1, RATE_KP4, 131071, 9000]
    bench.rate = rates[: bench.num_ports]
    await run_times(bench, [[0, 1, 2, 3, 40, 7, 11, 90]] * 3)


@cocotb.test()
async def reload_while_running(dut):
    bench = await start(dut)
    for second in ([10] * PRIOS, [300] * PRIOS, [0] * PRIOS, [0, 5, 0, 500, 1, 2, 0, 0xFFFF]):
        for offset in (3, 20, 150):
            first = [bench.send(port, 0xFF, 200) for port in range(bench.num_ports)]
            await bench.wait(offset)
            second_events = [bench.send(port, 0x5A if second[0] == 10 else 0xFF, second)
                             for port in range(bench.num_ports)]
            await bench.until(span(bench, first + second_events))
    bench.check()


@cocotb.test()
async def load_at_expiry(dut):
    """A second frame at every cycle around the first one's expiry, at three rates."""
    bench = await start(dut)
    for rate in (65536, RATE_KP1, RATE_KP4):
        bench.rate = [rate] * bench.num_ports
        quantum = QUANTUM / rate
        for time in (1, 2, 6):
            low = max(2, int(time * quantum) - 4)
            high = int((time + 1) * quantum) + 10
            for offset in range(low, high):
                await bench.wait(random.randint(0, 3))
                first = bench.send(0, 0xFF, time)
                second = bench.send(0, 0xFF, [time + 2] * PRIOS, edge=first.edge + offset)
                others = [bench.send(port, 0x0F, time, edge=first.edge + offset % 3)
                          for port in range(1, bench.num_ports)]
                await bench.until(span(bench, [first, second] + others))
    bench.check()


@cocotb.test()
async def enable_cleared_and_set(dut):
    bench = await start(dut)
    ports = range(bench.num_ports)
    bench.rate = [65536] * bench.num_ports
    bench.en = [0x00] * bench.num_ports
    events = [bench.send(port, 0xFF, 100) for port in ports]
    await bench.wait(20)
    assert all((bench.busy_trace[bench.cycle] >> port) & 1 for port in ports), "pr_busy low with timers running"
    assert bench.pause_trace[bench.cycle] == 0
    bench.en = [0x0F] * bench.num_ports
    await bench.wait(30)
    bench.en = [0xF0] * bench.num_ports
    await bench.wait(30)
    bench.en = [0xFF] * bench.num_ports
    await bench.until(span(bench, events))
    # a write in the cycle a frame is acted on
    edge = bench.cycle + 3
    events = [bench.send(port, 0xFF, 20, edge=edge) for port in ports]
    await bench.until(edge - 1)
    bench.en = [0x3C] * bench.num_ports
    await bench.until(span(bench, events))
    bench.en = [0xFF] * bench.num_ports
    bench.check()
    await idle_check(bench)


def busy_low_from(bench, port, events):
    """First edge at which every timer of the port that the events loaded must have stopped."""
    ends = [event.bounds(prio)[1] for event in events if event.port == port
            for prio in range(PRIOS) if (event.enable >> prio) & 1 and event.times[prio]]
    return max(ends)


@cocotb.test()
async def timers_run_with_every_enable_clear(dut):
    """Some timers of each port run with every PFC_RX_EN bit clear and no event: pr_busy holds while one must
    run and falls once the last has expired, and bits set later in a second pause show for the rest of it."""
    bench = await start(dut)
    ports = range(bench.num_ports)
    bench.en = [0x00] * bench.num_ports
    times = [0, 3, 0, 40, 0, 0, 120, 0]
    events = [bench.send(port, 0xFF if port % 2 == 0 else 0x5A, times) for port in ports]
    await bench.until(span(bench, events))
    for port in ports:
        first = busy_low_from(bench, port, events)
        for k in range(first, bench.cycle + 1):
            assert not (bench.busy_trace[k] >> port) & 1, f"port {port}: pr_busy high at edge {k}, stopped by {first}"
    bench.check()
    await idle_check(bench)

    bench.rate = [65536] * bench.num_ports
    events = [bench.send(port, 0xFF, [0, 5, 0, 60, 0, 200, 0, 9]) for port in ports]
    await bench.wait(150)
    assert bench.pause_trace[bench.cycle] == 0
    bench.en = [0xFF] * bench.num_ports
    await bench.until(span(bench, events))
    bench.check()
    await idle_check(bench)


@cocotb.test()
async def all_ports_every_cycle(dut):
    bench = await start(dut)
    bench.rate = [random.choice([131071, 76800, 30000]) for _ in range(bench.num_ports)]
    events = []
    for burst in range(3):
        base = bench.cycle + 3
        for step in range(200):
            for port in range(bench.num_ports):
                enable = random.randint(0, 255)
                events.append(bench.send(port, enable, bench.random_times(40), edge=base + step))
        await bench.until(base + 200)
        if burst == 1:
            bench.en = [random.randint(0, 255) for _ in range(bench.num_ports)]
        await bench.wait(random.randint(0, 30))
    bench.en = [0xFF] * bench.num_ports
    await bench.until(span(bench, events))
    bench.check()
    await idle_check(bench)


@cocotb.test()
async def reset_mid_pause(dut):
    bench = await start(dut)
    bench.rate = [65536] * bench.num_ports
    [bench.send(port, 0xFF, 500) for port in range(bench.num_ports)]
    await bench.wait(100)
    assert bench.pause_trace[bench.cycle] == (1 << (8 * bench.num_ports)) - 1
    await bench.reset(4)
    await bench.wait(1)
    assert bench.pause_trace[bench.cycle] == 0, "tx_pause high in the first cycle after reset"
    await bench.wait(5)
    events = [bench.send(port, 0x81, 30) for port in range(bench.num_ports)]
    await bench.until(span(bench, events))
    bench.check()
    await idle_check(bench)


async def stuck_case(bench, port, prio, limit, tick_div, hold_quanta, rate):
    """One pause held long enough; returns the cycles from its rise to PFC_RX_STUCK."""
    bench.rate[port] = rate
    bench.limit[port] = limit
    bench.tick_div = tick_div
    bench.tick_phase = random.randint(0, tick_div - 1)
    event = bench.send(port, 1 << prio, hold_quanta)
    await bench.until(span(bench, [event]))
    rises = bench.rising_edges(port, prio, event.edge, bench.cycle)
    stucks = bench.stuck_edges(port, prio, event.edge, bench.cycle)
    assert len(rises) == (1 if hold_quanta else 0), f"port {port} priority {prio}: {len(rises)} rises in one pause"
    return (rises or [None])[0], stucks


def stuck_bound(limit, tick_div):
    return limit * tick_div, (limit + 2) * tick_div + 8


@cocotb.test()
async def stuck_watch(dut):
    bench = await start(dut)
    for port in range(bench.num_ports):
        for limit, tick_div in ((1, 7), (3, 7), (10, 5), (2, 333), (1, 1), (40, 1)):
            prio = random.randrange(PRIOS)
            low, high = stuck_bound(limit, tick_div)
            rise, stucks = await stuck_case(bench, port, prio, limit, tick_div, 0, 65536)
            assert stucks == [], "a time of 0 paused"
            hold = math.ceil((high + 40) / 2)
            rise, stucks = await stuck_case(bench, port, prio, limit, tick_div, hold, 65536)
            assert len(stucks) == 1, f"limit {limit}: {len(stucks)} stuck pulses in one pause"
            delay = stucks[0] + STUCK_STATUS_LAG - rise
            assert low <= delay <= high, f"limit {limit} tick {tick_div}: stuck after {delay} cycles, bound {low} to {high}"
            # a pause that ends before the limit
            short = max(1, (low - 20) // 2)
            if short * 2 + 10 < low:
                rise, stucks = await stuck_case(bench, port, prio, limit, tick_div, short, 65536)
                assert stucks == [], f"limit {limit}: stuck after a pause of {short} quanta"
    bench.check()


@cocotb.test()
async def stuck_watch_once_per_pause(dut):
    bench = await start(dut)
    port = bench.num_ports - 1
    bench.rate[port] = 65536
    bench.limit[port] = 4
    bench.tick_div = 10
    first = bench.send(port, 0x04, 40)
    await bench.wait(60)
    # reloads that keep the pause unbroken
    second = bench.send(port, 0x04, 40)
    await bench.wait(60)
    third = bench.send(port, 0x04, 60)
    await bench.until(span(bench, [first, second, third]))
    stucks = bench.stuck_edges(port, 2, first.edge, bench.cycle)
    assert len(stucks) == 1, f"{len(stucks)} stuck pulses in one unbroken pause"
    # released and paused again
    again = bench.send(port, 0x04, 40)
    await bench.until(span(bench, [again]))
    stucks = bench.stuck_edges(port, 2, again.edge, bench.cycle)
    assert len(stucks) == 1, f"{len(stucks)} stuck pulses after the pause came back"
    # cleared enable ends the pause and restarts the watch
    bench.limit[port] = 0
    off = bench.send(port, 0x04, 60)
    await bench.until(span(bench, [off]))
    assert bench.stuck_edges(port, 2, off.edge, bench.cycle) == [], "stuck with the watch off"
    bench.check()


@cocotb.test()
async def stuck_watch_max_limit(dut):
    bench = await start(dut)
    port = 0
    limit = 0xFFFF
    low, high = stuck_bound(limit, 1)
    rise, stucks = await stuck_case(bench, port, 5, limit, 1, math.ceil((high + 40) / 2), 65536)
    assert len(stucks) == 1, f"{len(stucks)} stuck pulses at the largest limit"
    delay = stucks[0] + STUCK_STATUS_LAG - rise
    assert low <= delay <= high, f"stuck after {delay} cycles, bound {low} to {high}"
    bench.check()
