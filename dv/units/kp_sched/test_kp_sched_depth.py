"""Dequeue depth of each packet: the read that counts as its first, the occupancy sample, the enable
sample, and the subtraction of the stored cells with its floor and saturation.

The bench stands in for the walker, the banks' one-entry read request, the admission's counters of
whole occupancy and the register block. The counters show a charge in the cycle after it and a read's release in the second
cycle after the read, as admission applies them. The expected depth of a packet follows the rule of
the specification from the bench's own record of charges and reads: the occupancy of the accounting
queue in the cycle of the first cell's read, with the release of every earlier read, without its own,
and with a charge of that same cycle counted or not, less ceil((F + 4) / 64), floored at 0 and
saturated at 16,383.
"""

import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from sched_model import CELL_BYTES, FCS_BYTES, PRIOS, load_fields
from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
CNT_MAX = (1 << 15) - 1
DEPTH_MAX = (1 << 14) - 1
# the banks return a cell three cycles after its read, and the formatter takes the entry with it
ENTRY_LATENCY = 2
F = load_fields("kp_records.vh")


def stored_cells(length):
    return (length + FCS_BYTES + CELL_BYTES - 1) // CELL_BYTES


def depth_of(occupancy, length):
    return min(max(occupancy - stored_cells(length), 0), DEPTH_MAX)


@dataclass
class Packet:
    port: int
    prio: int
    length: int
    seq: int = 0

    @property
    def qid(self):
        return self.port * PRIOS + self.prio

    @property
    def cells(self):
        return stored_cells(self.length)


class DepthBench:
    def __init__(self, dut, valid_rate=0.8, conflict_rate=0.2, change_rate=0.0, enable_rate=0.0):
        self.dut = dut
        self.num_ports = int(dut.NUM_PORTS.value)
        self.nq = self.num_ports * PRIOS
        self.valid_rate = valid_rate
        self.conflict_rate = conflict_rate
        self.change_rate = change_rate
        self.enable_rate = enable_rate
        self.cycle = 0
        self.walker = deque()
        self.request = None
        self.occupancy = [0] * self.nq
        self.shown = [0] * self.nq
        self.pending_release = [0] * self.nq
        self.enable = 0
        self.expected = deque()
        self.entries = 0
        self.first_reads = 0
        self.waits = 0
        self.seq = 0
        self.results = []

    async def start(self):
        d = self.dut
        for name in ("lk_rd_valid", "lk_rd_first", "lk_rd_len", "bf_rd_ready", "bf_rd_fire", "bf_rd_rl",
                     "ad_pp_occ_all", "cs_telem_en"):
            getattr(d, name).value = 0
        d.scan_en.value = 0
        await fall_reset(d.clk, d.rst_n)
        Clock(d.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await ClockCycles(d.clk, 3)
        d.rst_n.value = 1
        await RisingEdge(d.clk)

    def add(self, packet):
        packet.seq = self.seq
        self.seq += 1
        for index in range(packet.cells):
            self.walker.append((packet, index))

    def set_occupancy(self, qid, value):
        """Sets a queue's count while no read or change of it is on its way."""
        assert not self.pending_release[qid]
        self.occupancy[qid] = value
        self.shown[qid] = value

    def change(self):
        """A charge or a release of some queue other than by a cell read, or none."""
        if random.random() >= self.change_rate:
            return None
        qid = random.randrange(self.nq)
        amount = random.randint(1, 40) * random.choice((1, 1, -1))
        if not 300 <= self.occupancy[qid] + amount <= CNT_MAX:
            return None
        return qid, amount

    async def step(self):
        d = self.dut
        c = self.cycle
        await Timer(1, unit="ps")

        if random.random() < self.enable_rate:
            self.enable = random.getrandbits(self.num_ports)
        d.cs_telem_en.value = self.enable

        # walker and the banks' request stage
        valid = int(bool(self.walker) and random.random() < self.valid_rate)
        head = self.walker[0] if self.walker else None
        fire = int(self.request is not None and random.random() >= self.conflict_rate)
        ready = int(self.request is None or fire)
        d.lk_rd_valid.value = valid
        d.lk_rd_first.value = int(head is not None and head[1] == 0) if valid else random.getrandbits(1)
        d.lk_rd_len.value = head[0].length if valid else random.getrandbits(14)
        d.bf_rd_ready.value = ready
        d.bf_rd_fire.value = fire
        # the carve flag is drawn at random, and the depth must not depend on it
        carve = random.getrandbits(1) << F["KP_RL_CARVE"]
        if self.request is not None:
            packet = self.request[0]
            d.bf_rd_rl.value = packet.port | (packet.prio << 2) | carve
        else:
            d.bf_rd_rl.value = (random.getrandbits(5) if self.num_ports == 4 else random.getrandbits(3) << 2) | carve
        # a count taken below zero by the reads of a floor case is shown as zero
        d.ad_pp_occ_all.value = sum(max(value, 0) << (15 * q) for q, value in enumerate(self.shown))
        change = self.change()

        await FallingEdge(d.clk)

        if self.request is not None and not fire:
            self.waits += 1
        fired_qid = None
        if fire:
            packet, index = self.request
            qid = packet.qid
            fired_qid = qid
            if index == 0:
                # occupancy before this cycle's own release, with a change of this cycle counted or not
                base = self.occupancy[qid]
                allowed = {depth_of(base, packet.length)}
                if change is not None and change[0] == qid:
                    allowed.add(depth_of(base + change[1], packet.length))
                enabled = (self.enable >> packet.port) & 1
                self.expected.append((c + ENTRY_LATENCY, packet, enabled, allowed))
                self.first_reads += 1
            self.occupancy[qid] -= 1
            self.request = None
        if valid and ready:
            self.request = self.walker.popleft()

        valid_out = int(d.sc_tm_valid.value)
        if valid_out:
            assert self.expected, f"cycle {c}: an entry with no first read"
            when, packet, enabled, allowed = self.expected.popleft()
            assert c == when, f"cycle {c}: entry of packet {packet.seq} due in cycle {when}"
            got_en = int(d.sc_tm_en.value)
            got = int(d.sc_tm_deq.value)
            assert got_en == enabled, f"packet {packet.seq}: enable {got_en}, expected {enabled}"
            assert got in allowed, f"packet {packet.seq} of queue {packet.qid}: depth {got}, expected one of {allowed}"
            self.entries += 1
            self.results.append((packet, got))
        assert not self.expected or self.expected[0][0] > c, f"cycle {c}: an entry is missing"

        # the counters show a change one cycle after it and a read's release two cycles after the read
        for qid in range(self.nq):
            self.shown[qid] -= self.pending_release[qid]
            self.pending_release[qid] = 0
        if fired_qid is not None:
            self.pending_release[fired_qid] += 1
        if change is not None:
            self.occupancy[change[0]] += change[1]
            self.shown[change[0]] += change[1]

        await RisingEdge(d.clk)
        self.cycle += 1

    async def run_until_idle(self, limit=200000):
        for _ in range(limit):
            if not self.walker and self.request is None and not self.expected:
                for _ in range(4):
                    await self.step()
                return
            await self.step()
        raise AssertionError(f"watchdog: {len(self.walker)} cells and {len(self.expected)} entries left")


async def start(dut, **kwargs):
    bench = DepthBench(dut, **kwargs)
    await bench.start()
    return bench


def random_packet(bench, queues=None, lengths=None):
    qid = random.choice(queues) if queues else random.randrange(bench.nq)
    length = random.choice(lengths) if lengths else random.randint(60, 2000)
    return Packet(port=qid // PRIOS, prio=qid % PRIOS, length=length)


@cocotb.test()
async def depth_random_traffic(dut):
    """Random packets of every queue with reads held back by writes, other charges and releases, and
    the enables changing; every entry holds its packet's enable and depth two cycles after its first read."""
    random.seed(41)
    bench = await start(dut, valid_rate=0.7, conflict_rate=0.25, change_rate=0.3, enable_rate=0.05)
    for qid in range(bench.nq):
        bench.set_occupancy(qid, random.randint(2000, 9000))
    for _ in range(1500):
        bench.add(random_packet(bench))
    await bench.run_until_idle()
    dut._log.info("%d packets, %d reads held by a write", bench.entries, bench.waits)
    assert bench.entries == 1500 and bench.waits > 1000


@cocotb.test()
async def depth_back_to_back(dut):
    """One queue's packets read back to back with no other change: each depth is exactly the stored
    cells of the packets behind it, so a sample one cycle early or late shows."""
    random.seed(42)
    bench = await start(dut, valid_rate=1.0, conflict_rate=0.0)
    qid = bench.nq - 1
    packets = [random_packet(bench, [qid], [60, 60, 61, 64, 124, 125, 200, 1000]) for _ in range(300)]
    bench.set_occupancy(qid, sum(p.cells for p in packets))
    for packet in packets:
        bench.add(packet)
    await bench.run_until_idle()
    behind = sum(p.cells for p in packets)
    for packet, got in bench.results:
        behind -= packet.cells
        assert got == min(behind, DEPTH_MAX), f"packet {packet.seq}: depth {got}, {behind} cells behind it"
    dut._log.info("%d packets", bench.entries)
    assert bench.entries == len(packets)


@cocotb.test()
async def depth_waits_between_reads(dut):
    """Reads of one queue held back by writes for one cycle or more, with one-cell packets between long
    ones: the sample follows the read that was performed, not the one that was issued."""
    random.seed(43)
    bench = await start(dut, valid_rate=1.0, conflict_rate=0.5)
    qid = 3
    packets = [random_packet(bench, [qid], [60, 60, 60, 124, 300]) for _ in range(400)]
    bench.set_occupancy(qid, sum(p.cells for p in packets) + 17)
    for packet in packets:
        bench.add(packet)
    await bench.run_until_idle()
    dut._log.info("%d packets, %d reads held by a write", bench.entries, bench.waits)
    assert bench.entries == len(packets) and bench.waits > 200


@cocotb.test()
async def depth_floor_and_saturation(dut):
    """The subtraction floors at 0 and saturates the 14-bit field, at and around both limits."""
    random.seed(44)
    bench = await start(dut, valid_rate=1.0, conflict_rate=0.0)
    cases = []
    for length in (60, 61, 64, 123, 124, 125, 1000, 9212, 16316):
        cells = stored_cells(length)
        for occupancy in (0, cells - 1, cells, cells + 1, DEPTH_MAX + cells - 1, DEPTH_MAX + cells,
                          DEPTH_MAX + cells + 1, 20000, CNT_MAX):
            if 0 <= occupancy <= CNT_MAX:
                cases.append((length, occupancy))
    qid = 0
    for length, occupancy in cases:
        packet = Packet(port=qid // PRIOS, prio=qid % PRIOS, length=length)
        bench.set_occupancy(qid, occupancy)
        bench.add(packet)
        await bench.run_until_idle()
        got = bench.results[-1][1]
        assert got == depth_of(occupancy, length), f"F {length}, occupancy {occupancy}: depth {got}"
    saturated = sum(1 for length, occupancy in cases if occupancy - stored_cells(length) > DEPTH_MAX)
    floored = sum(1 for length, occupancy in cases if occupancy < stored_cells(length))
    dut._log.info("%d cases, %d saturated, %d floored", len(cases), saturated, floored)
    assert saturated >= 20 and floored >= 10


@cocotb.test()
async def depth_enable_at_read(dut):
    """The enable of the packet's ingress port is taken in the cycle its first cell is read, whatever it
    was when the read was issued, with the enables changing in most cycles."""
    random.seed(45)
    bench = await start(dut, valid_rate=0.9, conflict_rate=0.4, enable_rate=0.7)
    for qid in range(bench.nq):
        bench.set_occupancy(qid, 4000)
    for _ in range(600):
        bench.add(random_packet(bench, lengths=[60, 60, 100]))
    await bench.run_until_idle()
    dut._log.info("%d packets, %d reads held by a write", bench.entries, bench.waits)
    assert bench.entries == 600 and bench.waits > 200
