import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

from sched_bench import F, Config, Packet, SchedBench, random_meta, random_packet
from sched_model import CELL_BYTES, FCS_BYTES, MAX_FRAME, PRIOS

ROCE_PORT = 4791


def backlog_producer(qids, depth, lengths):
    """Keeps every queue of qids at least depth packets deep."""

    def produce(bench):
        for qid in qids:
            if qid < bench.nq and len(bench.queues[qid]) < depth:
                bench.add(random_packet(qid, random.choice(lengths)))

    return produce


def random_producer(rate, max_backlog, lengths):
    def produce(bench):
        if bench.backlog() < max_backlog and random.random() < rate:
            qid = random.randrange(bench.nq)
            bench.add(random_packet(qid, random.choice(lengths)))

    return produce


async def start(dut, cfg):
    bench = SchedBench(dut, cfg)
    await bench.start()
    return bench


@cocotb.test()
async def service_order_random(dut):
    """Strict priority and DRR against the model under random backpressure."""
    random.seed(11)
    cfg = Config(deq_ready_rate=0.7, rd_ready_rate=0.8, host_pattern="random", buf_jitter=0.1,
                 ecc_rate=0.05, strict_mask=0b10100000,
                 quanta=tuple(random.choice((64, 300, 1500, 2048, 9000)) for _ in range(PRIOS)))
    bench = await start(dut, cfg)
    await bench.run(12000, random_producer(0.3, 60, list(range(64, 700))))
    await bench.drain()
    bench.finish()
    dut._log.info("%d packets, %d strict checks", len(bench.delivered), bench.strict_checks)
    assert len(bench.delivered) > 500


@cocotb.test()
async def service_order_backlogged(dut):
    """Every queue backlogged, mixed strict mask, the model decides every cycle."""
    random.seed(12)
    cfg = Config(deq_ready_rate=0.9, rd_ready_rate=0.9, host_pattern="always", done_latency=(3, 3),
                 strict_mask=0b01000001, quanta=(500, 700, 900, 1100, 1300, 1500, 1700, 1900))
    bench = await start(dut, cfg)
    lengths = [64, 65, 128, 200, 500, 1000]
    drr = backlog_producer([q for q in range(32) if q % PRIOS not in (0, 6)], 3, lengths)

    def produce(bench):
        drr(bench)
        if random.random() < 0.03:
            qid = random.randrange(bench.num_ports) * PRIOS + random.choice((0, 6))
            bench.add(random_packet(qid, random.choice((64, 300))))

    await bench.run(8000, produce)
    await bench.drain()
    bench.finish()
    served = [p.qid % PRIOS for p in bench.served]
    dut._log.info("served per prio %s", [served.count(p) for p in range(PRIOS)])
    assert all(served.count(p) > 0 for p in range(PRIOS))


@cocotb.test()
async def drr_share(dut):
    """Busy DRR priorities share bytes in the ratio of their quanta."""
    random.seed(13)
    quanta = (600, 1200, 2400, 4800, 2048, 2048, 2048, 2048)
    cfg = Config(host_pattern="always", quanta=quanta, done_latency=(1, 3))
    bench = await start(dut, cfg)
    qids = [port * PRIOS + prio for port in range(4) for prio in range(4)]
    await bench.run(30000, backlog_producer(qids, 3, list(range(64, 1519))))
    total = sum(bench.drr_bytes[:4])
    share_q = sum(quanta[:4])
    for p in range(4):
        got = bench.drr_bytes[p] / total
        want = quanta[p] / share_q
        dut._log.info("prio %d: %d bytes, share %.4f, quantum share %.4f", p, bench.drr_bytes[p], got, want)
        assert abs(got - want) < 0.1 * want, f"prio {p} share {got:.4f}, expected {want:.4f}"
    await bench.drain()
    bench.finish()


@cocotb.test()
async def strict_first(dut):
    """Strict priorities are served highest first and before every DRR priority."""
    random.seed(14)
    cfg = Config(deq_ready_rate=0.8, host_pattern="random", strict_mask=0b11000010, done_latency=(1, 2))
    bench = await start(dut, cfg)
    await bench.run(10000, random_producer(0.45, 80, [64, 100, 300]))
    await bench.drain()
    bench.finish()
    assert bench.strict_checks > 500


@cocotb.test()
async def fcs_strip_every_length(dut):
    """Every frame length mod 64, including last cells of FCS bytes only."""
    random.seed(15)
    cfg = Config(host_pattern="random", ecc_rate=0.1, buf_jitter=0.2, deq_ready_rate=0.6)
    bench = await start(dut, cfg)
    lengths = [64] + [CELL_BYTES * k + r for k in (1, 2, 3) for r in range(CELL_BYTES)] + [MAX_FRAME]
    for length in lengths:
        bench.add(random_packet(random.randrange(bench.nq), length))
    await bench.drain(60000)
    bench.finish()
    assert len(bench.delivered) == len(lengths)
    fcs_only = sum(1 for p in bench.delivered if 0 < len(p.frame) % CELL_BYTES <= FCS_BYTES)
    dut._log.info("%d frames, %d with a last cell of FCS only", len(lengths), fcs_only)
    assert fcs_only == 12


@cocotb.test()
async def metadata_and_ecc(dut):
    """Metadata on the first beat only, the ECC flag on the last beat only."""
    random.seed(16)
    cfg = Config(host_pattern="stalls", ecc_rate=0.15)
    bench = await start(dut, cfg)
    for _ in range(300):
        bench.add(random_packet(random.randrange(bench.nq), random.choice([64, 67, 130, 193, 260, 1000])))
    await bench.drain(60000)
    bench.finish()
    flagged = sum(1 for p in bench.delivered if any(p.ecc))
    dut._log.info("%d packets, %d with an uncorrectable cell", len(bench.delivered), flagged)
    assert flagged > 20


def roce_frame(ipv, tags, ecn, payload):
    eth = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if tags >= 2:
        eth = eth / Dot1AD(vlan=10, prio=3)
    if tags >= 1:
        eth = eth / Dot1Q(vlan=20, prio=random.randrange(8))
    if ipv == F["KP_IPV_4"]:
        l3 = IP(tos=(random.randrange(64) << 2) | ecn, ttl=64, id=random.getrandbits(16),
                src="10.0.0.1", dst="10.0.0.2")
    else:
        l3 = IPv6(tc=(random.randrange(64) << 2) | ecn, src="fd00::1", dst="fd00::2")
    pkt = eth / l3 / UDP(sport=random.getrandbits(16), dport=ROCE_PORT) / Raw(payload)
    body = bytes(pkt)
    if len(body) < 60:
        body += bytes(60 - len(body))
    return body + random.getrandbits(32).to_bytes(4, "little"), 14 + 4 * tags


@cocotb.test()
async def ce_rewrite(dut):
    """The CE rewrite is applied to the first beat of marked packets."""
    random.seed(17)
    cfg = Config(host_pattern="random")
    bench = await start(dut, cfg)
    count = 0
    for _ in range(200):
        ipv = random.choice((F["KP_IPV_4"], F["KP_IPV_6"]))
        tags = random.randrange(3)
        ecn = random.randrange(4)
        payload = bytes(random.getrandbits(8) for _ in range(random.randrange(12, 300)))
        frame, l3off = roce_frame(ipv, tags, ecn, payload)
        ect = ecn in (1, 2)
        mark = int(ect and random.random() < 0.7)
        qid = random.randrange(bench.nq)
        bench.add(Packet(qid=qid, frame=frame, meta=random_meta(qid, mark), ipv=ipv, l3off=l3off))
        count += mark
    await bench.drain(60000)
    bench.finish()
    for pkt in bench.delivered:
        if (pkt.meta >> F["KP_HM_MARK"]) & 1:
            got = Ether(pkt.expected_bytes())
            layer = got[IP] if IP in got else got[IPv6]
            assert (layer.tos if IP in got else layer.tc) & 3 == 3
            if IP in got:
                check = IP(bytes(got[IP]))
                del check.chksum
                assert IP(bytes(check)).chksum == got[IP].chksum
    dut._log.info("%d packets, %d marked", len(bench.delivered), count)
    assert count > 50


@cocotb.test()
async def host_stalls(dut):
    """Random and long host stalls lose and reorder nothing."""
    random.seed(18)
    cfg = Config(host_pattern="stalls", deq_ready_rate=0.9, buf_jitter=0.1, ecc_rate=0.02)
    bench = await start(dut, cfg)
    await bench.run(30000, random_producer(0.2, 100, list(range(64, 2000))))
    await bench.drain(60000)
    bench.finish()
    dut._log.info("%d packets, %d beats", len(bench.delivered), bench.host_beats)
    assert len(bench.delivered) > 300


@cocotb.test()
async def single_queue_rate(dut):
    """One queue of 64-byte frames gives one packet every two cycles."""
    random.seed(19)
    cfg = Config(host_pattern="always", done_latency=(3, 3))
    bench = await start(dut, cfg)
    for _ in range(1200):
        bench.add(random_packet(5, 64))
    await bench.run(2200)
    window = [c for c in bench.deq_cycles if 200 <= c < 2200]
    dut._log.info("%d dequeues in 2000 cycles, %d host beats", len(window), bench.host_beats)
    assert len(window) >= 1000, f"{len(window)} dequeues in 2000 cycles"
    await bench.drain()
    bench.finish()


@cocotb.test()
async def long_frames_line_rate(dut):
    """With the host always ready, long frames leave at one beat per cycle."""
    random.seed(20)
    cfg = Config(host_pattern="always", done_latency=(3, 3))
    bench = await start(dut, cfg)
    for _ in range(40):
        bench.add(random_packet(2, 4096))
    await bench.run(300)
    start_beats = bench.host_beats
    await bench.run(1000)
    beats = bench.host_beats - start_beats
    dut._log.info("%d host beats in 1000 cycles", beats)
    assert beats >= 990, f"{beats} host beats in 1000 cycles"
    await bench.drain()
    bench.finish()


@cocotb.test()
async def credit_return(dut):
    """Credit returns pass in order, and cr_tready is low while the Q-Channel is stopped."""
    random.seed(21)
    cfg = Config(check_model=False)
    bench = await start(dut, cfg)
    sent = []
    got = []
    pending = None
    stopped = 0
    for cycle in range(6000):
        if pending is None and random.random() < 0.6:
            pending = random.getrandbits(48)
        ready = int(random.random() < 0.5)
        if int(dut.sc_busy.value) == 0 and random.random() < 0.02:
            stopped ^= 1
        dut.cs_qstopped.value = stopped
        dut.cr_tvalid.value = int(pending is not None)
        dut.cr_tdata.value = pending if pending is not None else 0
        dut.qc_cr_ready.value = ready
        await FallingEdge(dut.clk)
        if stopped:
            assert not int(dut.cr_tready.value), f"cycle {cycle}: cr_tready high while stopped"
        if pending is not None and int(dut.cr_tready.value):
            sent.append(pending)
            pending = None
        if int(dut.sc_cr_valid.value) and ready:
            got.append(int(dut.sc_cr_data.value))
        await RisingEdge(dut.clk)
    dut.cr_tvalid.value = 0
    dut.cs_qstopped.value = 0
    dut.qc_cr_ready.value = 1
    for _ in range(10):
        await FallingEdge(dut.clk)
        if int(dut.sc_cr_valid.value):
            got.append(int(dut.sc_cr_data.value))
        await RisingEdge(dut.clk)
    assert got == sent, f"{len(got)} returns delivered, {len(sent)} accepted"
    assert not int(dut.sc_busy.value)
    dut._log.info("%d credit returns", len(sent))


@cocotb.test()
async def short_read_latency(dut):
    """Cells that come back three cycles after their read fires, the shortest time the dequeue depth
    allows, under random backpressure everywhere."""
    random.seed(22)
    cfg = Config(buf_latency=3, buf_jitter=0.3, rd_ready_rate=0.7, deq_ready_rate=0.8,
                 host_pattern="random", ecc_rate=0.05, done_latency=(1, 1), strict_mask=0b00010000,
                 quanta=(128, 256, 512, 1024, 64, 64, 9000, 3000))
    bench = await start(dut, cfg)
    lengths = [64, 65, 66, 67, 68, 69, 127, 128, 129, 130, 131, 132, 133, 200, 1500]
    await bench.run(15000, random_producer(0.25, 50, lengths))
    await bench.drain()
    bench.finish()
    dut._log.info("%d packets, %d beats", len(bench.delivered), bench.host_beats)
    assert len(bench.delivered) > 1000


@cocotb.test()
async def drr_rate_unequal_quanta(dut):
    """Two DRR priorities of 64-byte frames with quanta 1:8 keep one packet every two cycles
    when the link drops its ready for a cycle after each dequeue and charges two cycles later."""
    random.seed(23)
    quanta = (256, 2048, 2048, 2048, 2048, 2048, 2048, 2048)
    cfg = Config(host_pattern="always", quanta=quanta, done_latency=(2, 2), ready_gap=True)
    bench = await start(dut, cfg)
    await bench.run(4200, backlog_producer([0, 1], 4, [64]))
    window = [c for c in bench.deq_cycles if 200 <= c < 4200]
    served = [p.qid for p in bench.served[100:]]
    dut._log.info("%d dequeues in 4000 cycles, prio 0 %d, prio 1 %d", len(window), served.count(0), served.count(1))
    assert len(window) >= 1990, f"{len(window)} dequeues in 4000 cycles"
    ratio = served.count(1) / served.count(0)
    assert 7 < ratio < 9, f"service ratio {ratio:.2f}, expected 8"
    await bench.drain()
    bench.finish()


def set_quantum(bench, prio, value):
    """Writes one quantum between two cycles, for the scheduler and the model alike."""
    quanta = list(bench.cfg.quanta)
    quanta[prio] = value
    bench.cfg.quanta = tuple(quanta)
    bench.dut.cs_drr_quantum.value = sum(q << (16 * p) for p, q in enumerate(quanta))


@cocotb.test()
async def zero_quantum_parks_priority(dut):
    """A priority whose quantum is written 0 after it emptied with credit left is not served when
    packets reach it again, nor while its quantum toggles under a backlog, and drains once its
    quantum is restored."""
    random.seed(24)
    parked = PRIOS - 1
    cfg = Config(host_pattern="always", done_latency=(1, 3), quanta=(2048,) * PRIOS)
    bench = await start(dut, cfg)

    # credit left over from one short packet
    bench.add(random_packet(parked, 64))
    await bench.drain()
    set_quantum(bench, parked, 0)
    parked_from = bench.cycle
    await bench.run(20)

    ports = range(bench.num_ports)
    parked_qids = [port * PRIOS + parked for port in ports]
    for qid in parked_qids:
        for _ in range(3):
            bench.add(random_packet(qid, random.choice((64, 300))))
    others = backlog_producer([port * PRIOS + prio for port in ports for prio in (0, 3)], 2, [64, 200, 1500])
    await bench.run(3000, others)

    # quantum toggled under a backlog of every priority
    zero_cycles = set(range(parked_from, bench.cycle))
    backlog = backlog_producer([port * PRIOS + prio for port in ports for prio in (0, 3, parked)], 2,
                               [64, 200, 1500])
    for _ in range(30):
        set_quantum(bench, parked, 2048)
        await bench.run(random.randint(50, 300), backlog)
        set_quantum(bench, parked, 0)
        start_cycle = bench.cycle
        await bench.run(random.randint(1, 80), backlog)
        zero_cycles.update(range(start_cycle, bench.cycle))

    served_zero = [(c, p.qid) for c, p in zip(bench.deq_cycles, bench.served)
                   if p.qid % PRIOS == parked and c in zero_cycles]
    assert not served_zero, f"served with a quantum of 0 (cycle, queue): {served_zero[:4]}"
    served_parked = sum(1 for p in bench.served if p.qid % PRIOS == parked)
    dut._log.info("%d packets of the parked priority served while its quantum was 2048", served_parked)
    assert served_parked > 20

    set_quantum(bench, parked, 2048)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def credit_ready_after_reset(dut):
    """cr_tready stays low in reset and in the first cycle after it, and no return is lost there."""
    bench = SchedBench(dut, Config(check_model=False))
    await bench.start()
    dut.qc_cr_ready.value = 0
    dut.cr_tdata.value = 0x123456789ABC
    dut.cr_tvalid.value = 1
    dut.rst_n.value = 0
    dut.scan_en.value = 0
    for cycle in range(3):
        await FallingEdge(dut.clk)
        assert not int(dut.cr_tready.value), f"cr_tready high in reset cycle {cycle}"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert not int(dut.cr_tready.value), "cr_tready high in the first cycle after reset"
    taken = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if int(dut.cr_tready.value):
            taken += 1
            break
    assert taken, "cr_tready never rose after reset"
    await RisingEdge(dut.clk)
    dut.cr_tvalid.value = 0
    dut.qc_cr_ready.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.sc_cr_valid.value), "the return taken after reset did not reach the QP context"
    assert int(dut.sc_cr_data.value) == 0x123456789ABC
