"""Cell queue overflow after a frame's first two cells: the abort cell, the counters and the next frame."""

import cocotb

from ingress_bench import (CELL_BYTES, CERR_ABORT, EV_COUNT, EV_NAMES, EV_OVERFLOW, EV_RX, Cell, IngressBench,
                           compare, expected_cells, frame_bytes)

# the merge reads one cell ahead into the head of each queue, so a port that the merge
# does not serve holds its queue depth plus one cell
HEAD_CELLS = 1


def queue_depth(bench):
    return 4 if bench.num_ports == 1 else 128


def held_cells(bench):
    return queue_depth(bench) + HEAD_CELLS


def overflow_cells(frame, taken):
    """Cells of a frame whose cell `taken` + 1 found the queue full: the cells before it and an abort cell."""
    whole = expected_cells(frame, 9216)[0]
    assert len(whole) > taken, "the frame does not reach the full queue"
    return whole[:taken] + [Cell(b"", False, True, CERR_ABORT)]


def events(rx=0, overflow=0):
    counts = [0] * EV_COUNT
    counts[EV_RX] = rx
    counts[EV_OVERFLOW] = overflow
    return counts


def check_events(bench, port, want):
    got = bench.take_events(port)
    assert got == want, f"port {port}: events {dict(zip(EV_NAMES, got))}, expected {dict(zip(EV_NAMES, want))}"


async def ready(seed):
    bench = IngressBench(cocotb.top, seed)
    await bench.start(port_en=0)
    for port in range(bench.num_ports):
        bench.send(port, frame_bytes(bench.rng, 70))
    await bench.drain()
    for port in range(bench.num_ports):
        bench.take_cells(port)
        bench.take_events(port)
    bench.set_port_en((1 << bench.num_ports) - 1)
    return bench


def set_hold(bench, mask):
    bench.dut.merge_hold.value = mask


async def mac_done(bench, port, item):
    mac = bench.macs[port]
    while item not in mac.done or mac.driving:
        await bench.wait(1)
    await bench.wait(8)


async def release(bench):
    set_hold(bench, 0)
    await bench.drain()


async def next_frame_whole(bench, port, length):
    after = frame_bytes(bench.rng, length)
    bench.send(port, after)
    await bench.drain()
    cells, counts = expected_cells(after, 9216)
    compare(port, bench.take_cells(port), cells)
    check_events(bench, port, counts)


def test_ports(bench):
    return sorted({0, bench.num_ports - 1})


@cocotb.test()
async def queue_fills_mid_frame(dut):
    """The merge holds the port while a long frame arrives: its cells up to the full queue, then an abort cell."""
    bench = await ready(41)
    taken = held_cells(bench)
    for port in test_ports(bench):
        set_hold(bench, 1 << port)
        frame = frame_bytes(bench.rng, (taken + 3) * CELL_BYTES + 21)
        item = bench.send(port, frame)
        await mac_done(bench, port, item)
        assert bench.take_cells(port) == [], "a held port passed a cell"
        check_events(bench, port, events(rx=1, overflow=1))
        await release(bench)
        compare(port, bench.take_cells(port), overflow_cells(frame, taken))
        check_events(bench, port, events())

        # the next frame is whole
        await next_frame_whole(bench, port, 3 * CELL_BYTES + 5)


@cocotb.test()
async def other_ports_unchanged(dut):
    """While one port's frame overflows, the frames of the other ports pass whole."""
    bench = await ready(42)
    if bench.num_ports == 1:
        return
    taken = held_cells(bench)
    held = bench.num_ports - 1
    set_hold(bench, 1 << held)
    frame = frame_bytes(bench.rng, (taken + 2) * CELL_BYTES)
    item = bench.send(held, frame)
    want = {}
    for port in range(bench.num_ports - 1):
        want[port] = []
        for length in (64, 200, 1500, 65, 300):
            other = frame_bytes(bench.rng, length)
            bench.send(port, other)
            want[port] += expected_cells(other, 9216)[0]
    await mac_done(bench, held, item)
    await release(bench)
    compare(held, bench.take_cells(held), overflow_cells(frame, taken))
    check_events(bench, held, events(rx=1, overflow=1))
    for port in want:
        compare(port, bench.take_cells(port), want[port])
        check_events(bench, port, events(rx=5))


@cocotb.test()
async def queue_full_at_last_beat(dut):
    """The queue fills with the last cell of a frame, and a last cell finds the queue full."""
    bench = await ready(43)
    taken = held_cells(bench)
    for port in test_ports(bench):
        # the last cell takes the last entry: the frame is whole and the next one is dropped whole
        set_hold(bench, 1 << port)
        fits = frame_bytes(bench.rng, (taken - 1) * CELL_BYTES + 30)
        bench.send(port, fits)
        dropped = bench.send(port, frame_bytes(bench.rng, 150))
        await mac_done(bench, port, dropped)
        check_events(bench, port, events(rx=2, overflow=1))
        await release(bench)
        compare(port, bench.take_cells(port), expected_cells(fits, 9216)[0])
        check_events(bench, port, events())

        # the last cell finds the queue full: the cells before it and an abort cell, with
        # no skipped beats, and a frame right behind it is dropped whole while the abort cell waits
        set_hold(bench, 1 << port)
        frame = frame_bytes(bench.rng, taken * CELL_BYTES + 30)
        bench.send(port, frame)
        dropped = bench.send(port, frame_bytes(bench.rng, 200))
        await mac_done(bench, port, dropped)
        check_events(bench, port, events(rx=2, overflow=2))
        await release(bench)
        compare(port, bench.take_cells(port), overflow_cells(frame, taken))
        check_events(bench, port, events())

        await next_frame_whole(bench, port, 2 * CELL_BYTES + 1)


@cocotb.test()
async def abort_cell_waiting(dut):
    """The next frame starts while the abort cell waits: dropped whole before the abort cell has an entry,
    taken whole once the abort cell is in the queue and two entries are free."""
    bench = await ready(44)
    depth = queue_depth(bench)
    taken = held_cells(bench)
    served = 3
    for port in test_ports(bench):
        set_hold(bench, 1 << port)
        frame = frame_bytes(bench.rng, (taken + 4) * CELL_BYTES)
        item = bench.send(port, frame)
        await mac_done(bench, port, item)
        early = bench.send(port, frame_bytes(bench.rng, 300))
        await mac_done(bench, port, early)
        check_events(bench, port, events(rx=2, overflow=2))

        # the merge takes exactly three cells, and the abort cell enters the entry that the first frees
        set_hold(bench, 0)
        await bench.wait(served)
        set_hold(bench, 1 << port)
        await bench.wait(4)
        assert len(bench.cells[port]) == served, f"{len(bench.cells[port])} cells left the held port"
        entries = depth - served + 1
        assert entries <= depth - 2, "the next frame would not find two free entries"

        # two cells fill the two entries left, so the frame is taken whole behind the abort cell
        late = frame_bytes(bench.rng, 2 * CELL_BYTES - 7)
        item = bench.send(port, late)
        await mac_done(bench, port, item)
        check_events(bench, port, events(rx=1))
        await release(bench)
        compare(port, bench.take_cells(port), overflow_cells(frame, taken) + expected_cells(late, 9216)[0])
        check_events(bench, port, events())


async def free_two(bench, port, after):
    """After `after` cycles the merge takes two cells from the held port."""
    await bench.wait(after)
    set_hold(bench, 0)
    await bench.wait(2)
    set_hold(bench, 1 << port)


@cocotb.test()
async def one_cell_frame_at_abort_entry(dut):
    """Two entries free up while the abort cell waits, a cycle later against a one-cell frame in each run: the
    frame is dropped whole while the abort cell waits and taken whole once the abort cell is queued."""
    bench = await ready(45)
    taken = held_cells(bench)
    outcomes = set()
    for port in test_ports(bench):
        for delay in range(12):
            set_hold(bench, 1 << port)
            frame = frame_bytes(bench.rng, (taken + 2) * CELL_BYTES)
            item = bench.send(port, frame)
            await mac_done(bench, port, item)
            check_events(bench, port, events(rx=1, overflow=1))

            # the abort cell enters the first entry that frees, and one is left
            cocotb.start_soon(free_two(bench, port, delay))
            await bench.wait(6)
            short = frame_bytes(bench.rng, CELL_BYTES)
            item = bench.send(port, short)
            await mac_done(bench, port, item)
            await bench.wait(8)
            counts = bench.take_events(port)
            dropped = counts[EV_OVERFLOW]
            assert counts == events(rx=1, overflow=dropped) and dropped < 2, \
                f"port {port}: events {dict(zip(EV_NAMES, counts))} for a one-cell frame"
            outcomes.add(dropped)
            await release(bench)
            kept = [] if dropped else expected_cells(short, 9216)[0]
            compare(port, bench.take_cells(port), overflow_cells(frame, taken) + kept)
    assert outcomes == {0, 1}, f"outcomes {outcomes}, the sweep missed the abort cell's entry"
