"""Burst tolerance: how long ports may present a beat in every cycle before a frame is dropped."""

import cocotb

from ingress_bench import (CLOCK_MHZ, EV_OVERFLOW, LINE_RATE_GBPS, WIRE_OVERHEAD, IngressBench, compare,
                           expected_cells, frame_bytes)

WORST = 65
JUMBO = 9216


def line_rate_gaps(length, beat_bytes, count):
    """Idle cycles after each of `count` frames so that the port runs at exactly the line rate on average."""
    per_frame = (length + WIRE_OVERHEAD) * 8 * CLOCK_MHZ / (LINE_RATE_GBPS * 1000)
    beats = -(-length // beat_bytes)
    gaps, clock, start = [], 0.0, 0
    for _ in range(count):
        clock += per_frame
        nxt = int(clock)
        gaps.append(max(0, nxt - start - beats))
        start = max(nxt, start + beats)
    return gaps


async def burst(dut, seed, burst_ports, burst_lengths, others_length, others_count):
    """Sends the burst frames back to back and the other ports at line rate; returns the bench, the start and the frames."""
    bench = IngressBench(dut, seed, watchdog=600_000)
    await bench.start(port_en=0)
    await bench.wait(40)
    bench.set_port_en((1 << bench.num_ports) - 1)
    await bench.wait(2)
    start = bench.cycle
    sent = {}
    for port in range(bench.num_ports):
        if port in burst_ports:
            sent[port] = [frame_bytes(bench.rng, length) for length in burst_lengths]
            for frame in sent[port]:
                bench.send(port, frame)
        else:
            sent[port] = []
            for gap in line_rate_gaps(others_length, bench.beat_bytes, others_count):
                frame = frame_bytes(bench.rng, others_length)
                sent[port].append(frame)
                bench.send(port, frame, gap_after=gap)
    await bench.drain(limit=400_000)
    return bench, start, sent


def overflows(bench):
    return sum(bench.take_events(port)[EV_OVERFLOW] for port in range(bench.num_ports))


def check_whole(bench, sent):
    for port in range(bench.num_ports):
        want = []
        for frame in sent[port]:
            want += expected_cells(frame, JUMBO)[0]
        compare(port, bench.take_cells(port), want)


@cocotb.test()
async def one_port_worst_frames(dut):
    """One port at a beat every cycle with 65-byte frames, the others at 25 Gb/s with 65-byte frames."""
    if int(dut.NUM_PORTS.value) == 1:
        bench, start, sent = await burst(dut, 61, (0,), [WORST] * 4000, WORST, 0)
        assert overflows(bench) == 0
        check_whole(bench, sent)
        return
    bench, start, _ = await burst(dut, 61, (0,), [WORST] * 1200, WORST, 700)
    assert bench.first_overflow is not None, "no frame was dropped"
    tolerated = bench.first_overflow - start
    dut._log.info("one port, 65-byte frames: first drop after %d cycles of a beat every cycle", tolerated)
    assert tolerated >= 1900, f"first drop after {tolerated} cycles"


@cocotb.test()
async def one_port_jumbo_frames(dut):
    """One port at a beat every cycle with 9,216-byte frames, the others at 25 Gb/s with 65-byte frames: no drop."""
    if int(dut.NUM_PORTS.value) == 1:
        bench, _, sent = await burst(dut, 62, (0,), [JUMBO] * 8, WORST, 0)
    else:
        bench, _, sent = await burst(dut, 62, (0,), [JUMBO] * 4, WORST, 260)
    assert overflows(bench) == 0
    check_whole(bench, sent)


@cocotb.test()
async def all_ports_worst_frames(dut):
    """Every port at a beat every cycle with 65-byte frames."""
    if int(dut.NUM_PORTS.value) == 1:
        return
    bench, start, _ = await burst(dut, 63, (0, 1, 2, 3), [WORST] * 500, WORST, 0)
    assert bench.first_overflow is not None, "no frame was dropped"
    tolerated = bench.first_overflow - start
    dut._log.info("all ports, 65-byte frames: first drop after %d cycles of a beat every cycle", tolerated)
    assert tolerated >= 800, f"first drop after {tolerated} cycles"


@cocotb.test()
async def all_ports_cell_multiples(dut):
    """Every port at a beat every cycle with frames of whole cells, 9,216 bytes among them: no drop."""
    if int(dut.NUM_PORTS.value) == 1:
        return
    lengths = [JUMBO, 1024, 64, 128, JUMBO, 4096, 192, JUMBO]
    bench, _, sent = await burst(dut, 64, (0, 1, 2, 3), lengths, WORST, 0)
    assert overflows(bench) == 0
    check_whole(bench, sent)
