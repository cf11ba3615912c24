"""Telemetry trailers on the host stream: every length class, the enable per packet, field limits,
back-to-back and one-cell packets, host stalls, CE rewrite and ECC flags."""

import random

import cocotb

from sched_bench import DEPTH_MAX, F, Config, Packet, SchedBench, random_meta, random_packet
from sched_model import CELL_BYTES, FCS_BYTES, MAX_FRAME
from test_kp_sched import random_producer, roce_frame

SPLIT_CLASSES = (61, 62, 63)


async def start(dut, cfg):
    bench = SchedBench(dut, cfg)
    await bench.start()
    return bench


def length_class(pkt):
    return pkt.length % CELL_BYTES


@cocotb.test()
async def trailer_every_length(dut):
    """Every frame length modulo 64, each with and without a trailer, under random host readiness."""
    random.seed(31)
    cfg = Config(host_pattern="random", buf_jitter=0.2, deq_ready_rate=0.6, ecc_rate=0.05)
    bench = await start(dut, cfg)
    lengths = [64] + [CELL_BYTES * k + r for k in (1, 2, 3) for r in range(CELL_BYTES)] + [MAX_FRAME]
    for length in lengths:
        for telem in (1, 0):
            depths = (random.getrandbits(14), random.getrandbits(14))
            bench.add(random_packet(random.randrange(bench.nq), length), (telem, *depths))
    await bench.drain(80000)
    bench.finish()
    assert len(bench.delivered) == 2 * len(lengths)
    stamped = [p for p in bench.delivered if p.telem]
    classes = {length_class(p) for p in stamped}
    dut._log.info("%d packets, %d stamped, %d length classes", len(bench.delivered), len(stamped), len(classes))
    assert classes == set(range(CELL_BYTES))


@cocotb.test()
async def trailer_random_enable(dut):
    """Packets of random lengths, half of them stamped, with the depth fields at random and at their limits."""
    random.seed(32)
    cfg = Config(host_pattern="random", deq_ready_rate=0.8, rd_ready_rate=0.8, buf_jitter=0.1,
                 ecc_rate=0.03, telem_rate=0.5)
    bench = await start(dut, cfg)
    await bench.run(15000, random_producer(0.3, 60, list(range(64, 700))))
    await bench.drain()
    bench.finish()
    stamped = [p for p in bench.delivered if p.telem]
    limits = sum(1 for p in stamped if DEPTH_MAX in (p.enq_depth, p.deq_depth))
    dut._log.info("%d packets, %d stamped, %d with a field at 16,383", len(bench.delivered), len(stamped), limits)
    assert len(stamped) > 300 and len(bench.delivered) - len(stamped) > 300
    assert limits > 50


@cocotb.test()
async def trailer_split_classes(dut):
    """The trailer split over the last two beats (F modulo 64 of 61 to 63), beside the FCS-only cell of
    F modulo 64 of 0, one cell to four, at the shortest read latency."""
    random.seed(33)
    cfg = Config(host_pattern="random", buf_latency=3, buf_jitter=0.3, rd_ready_rate=0.7)
    bench = await start(dut, cfg)
    for _ in range(4):
        for cells in (1, 2, 3, 4):
            for rem in SPLIT_CLASSES + (0, 60):
                length = CELL_BYTES * (cells - 1) + rem + FCS_BYTES
                if length < 64:
                    continue
                for telem in (1, 0):
                    depths = (random.choice((0, DEPTH_MAX, random.getrandbits(14))), random.getrandbits(14))
                    bench.add(random_packet(random.randrange(bench.nq), length), (telem, *depths))
    await bench.drain(60000)
    bench.finish()
    split = [p for p in bench.delivered if p.telem and length_class(p) in SPLIT_CLASSES]
    dut._log.info("%d packets, %d with a split trailer", len(bench.delivered), len(split))
    assert len(split) >= 36


@cocotb.test()
async def trailer_one_cell_back_to_back(dut):
    """One-cell packets (F of 60) from one queue back to back, the enable alternating in runs, keep one
    packet every two cycles, and each stamped one is a single beat of 64 bytes."""
    random.seed(34)
    cfg = Config(host_pattern="always", done_latency=(3, 3))
    bench = await start(dut, cfg)
    for index in range(1200):
        telem = (index // random.choice((1, 2, 3))) % 2
        bench.add(random_packet(5, 64), (telem, random.getrandbits(14), random.getrandbits(14)))
    await bench.run(2200)
    window = [c for c in bench.deq_cycles if 200 <= c < 2200]
    dut._log.info("%d dequeues in 2000 cycles, %d host beats", len(window), bench.host_beats)
    assert len(window) >= 1000, f"{len(window)} dequeues in 2000 cycles"
    await bench.drain()
    bench.finish()
    assert bench.stamped > 400


@cocotb.test()
async def trailer_host_stalls(dut):
    """Random and long host stalls with stamped and plain packets lose, reorder and change nothing."""
    random.seed(35)
    cfg = Config(host_pattern="stalls", deq_ready_rate=0.9, buf_jitter=0.1, ecc_rate=0.02, telem_rate=0.6)
    bench = await start(dut, cfg)
    await bench.run(30000, random_producer(0.2, 100, list(range(64, 2000))))
    await bench.drain(60000)
    bench.finish()
    dut._log.info("%d packets, %d stamped, %d beats", len(bench.delivered), bench.stamped, bench.host_beats)
    assert bench.stamped > 150


@cocotb.test()
async def trailer_with_ce_rewrite(dut):
    """A marked packet keeps its CE rewrite in bytes before F and carries its trailer after them."""
    random.seed(36)
    cfg = Config(host_pattern="random", ecc_rate=0.1)
    bench = await start(dut, cfg)
    marked = 0
    for _ in range(200):
        ipv = random.choice((F["KP_IPV_4"], F["KP_IPV_6"]))
        ecn = random.choice((1, 2))
        payload = bytes(random.getrandbits(8) for _ in range(random.randrange(12, 300)))
        frame, l3off = roce_frame(ipv, random.randrange(3), ecn, payload)
        mark = random.getrandbits(1)
        qid = random.randrange(bench.nq)
        bench.add(Packet(qid=qid, frame=frame, meta=random_meta(qid, mark), ipv=ipv, l3off=l3off),
                  (1, random.getrandbits(14), random.getrandbits(14)))
        marked += mark
    await bench.drain(60000)
    bench.finish()
    flagged = sum(1 for p in bench.delivered if any(p.ecc))
    dut._log.info("%d packets, %d marked, %d with an ECC flag", len(bench.delivered), marked, flagged)
    assert marked > 50 and flagged > 20
