import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from kp4env import PortsEnv, find_cells, flip, random_frame
from kpenv import RESP_OKAY, packets, random_pause, regs, watchdog
from kpmodel import telem
from test_top_ce_wrap import ip_with_checksum
from test_top_ecc import victim_payload

QPNS = (0x000D01, 0x000D02, 0x010D03, 0x000D04)
# the filler is received on priority 6 and scheduled from the strict priority 7
FILLER_QPN = 0x000D7F
FILLER_PRIO = 7
FILLER_PCP = 6
FILLER_LENGTH = 9000
NON_ROCE_PRIO = 2
TELEM = regs.P_TELEM

LENGTHS = (60, 61, 62, 63, 64, 124, 125, 126, 127, 128, 9212)
WORD_BITS = 72
CAP_CELLS = 16384 - 256


def telem_reg(port):
    return regs.port_reg(port, TELEM)


def tag(pcp):
    return ((packets.TPID_CTAG, pcp, 10 + pcp),)


def filler():
    return packets.roce_sized(FILLER_QPN, FILLER_LENGTH, tags=tag(FILLER_PCP))


def lone(record):
    """A frame sent to an idle queue: its ENQ_DEPTH is exact, and its DEQ_DEPTH is held to a window with
    nothing else of the queue in it."""
    record.exact = {"enq"}
    return record


class TelemEnv(PortsEnv):
    """Every port of either build with the host output held by a filler when a case needs a stalled host."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.offered = []

    def _telem_packet(self, offers, meta, data, expected, quiet=0):
        if offers:
            self.offered.append((offers[0], meta.port, meta.telem))
        super()._telem_packet(offers, meta, data, expected, quiet)

    async def start(self, qpns=QPNS, telem_ports=None, shared_pool=14000, alpha=3, floor=32, port_regs=None,
                    queue_regs=None, global_regs=None):
        ports = self.num_ports
        global_regs = dict(global_regs or {})
        global_regs.setdefault(regs.STRICT_MASK, 1 << FILLER_PRIO)
        port_regs = dict(port_regs or {})
        port_regs.setdefault(regs.P_CFG, NON_ROCE_PRIO << 1)
        await self.bring_up(qpns=qpns[:ports], shared_pool=shared_pool, alpha=alpha, floor=floor,
                            port_regs=port_regs, queue_regs=queue_regs, global_regs=global_regs)
        await self.qp_install(FILLER_QPN, ovr_en=True, ovr_prio=FILLER_PRIO)
        for port in range(ports) if telem_ports is None else telem_ports:
            await self.telem_enable(port, 1)

    async def block_output(self):
        """Host stalled with its output full of the filler's cells, so that no other queue is read."""
        self.host.pause = True
        self.credit_hold = True
        self.queue_frame(filler(), 0)
        await self.wait_idle()
        await ClockCycles(self.dut.clk, 100)

    async def release_output(self, rng=None, busy=0.0):
        """Host reads everything, with stalls about busy of the cycles, and the credits go back."""
        if rng is not None and busy:
            self.host.set_pause_generator(random_pause(rng, busy))
        self.host.pause = False
        self.credit_hold = False
        while self.pending():
            await ClockCycles(self.dut.clk, 32)
        self.host.clear_pause_generator()

    async def settle(self, cycles=None):
        """Every frame has left the MAC and, by default, has been decided."""
        await self.wait_idle()
        await ClockCycles(self.dut.clk, cycles or telem.DECIDE_CYCLES[self.num_ports] + 100)

    def mark_drain(self):
        """Asks for the exact dequeue depth of every packet still on its way, but the filler's, whose first
        beat was offered before the queue was filled."""
        for queue in self.expected.values():
            for outcome in queue:
                if outcome.meta.qpn != FILLER_QPN:
                    outcome.exact.add("deq")

    def summary(self, start, name):
        stamps = self.stamps[start:]
        enq_exact = sum(stamp.enq_exact is not None for stamp in stamps)
        deq_exact = sum(stamp.deq_exact is not None for stamp in stamps)
        largest = max([max(stamp.enq, stamp.deq) for stamp in stamps] or [0])
        self.log.info("%s: %d stamped packets, %d with an exact ENQ_DEPTH, %d with an exact DEQ_DEPTH, largest "
                      "depth %d", name, len(stamps), enq_exact, deq_exact, largest)
        return stamps

    def count_pfc(self):
        for port in range(self.num_ports):
            for _, frame in self.port_pfc[port]:
                name = "PFC_XOFF_FRAMES" if any(frame["times"]) else "PFC_XON_FRAMES"
                self.model.port_stats[port][name] += 1
            self.port_pfc[port] = []


def length_frames(length, qpn, index):
    """The frame kinds of one length: RoCEv2 over IPv4 and IPv6, UDP, padded and tagged UDP, and not IP."""
    frames = [packets.roce_sized(qpn, length, psn=index), packets.udp_sized(length, seed=index),
              packets.raw_l2(length, seed=index)]
    if length >= len(packets.roce(qpn, ipv=6, tags=tag(3))):
        frames.append(packets.roce_sized(qpn, length, psn=index, ipv=6, tags=tag(3)))
    if length <= 64:
        frames.append(packets.udp_ip(b"\x00" * 4, tags=tag(0), pad_to=length))
    return frames


@cocotb.test()
async def trailer_per_port_and_length(dut):
    """Every length class, one packet at a time on an idle queue, with TELEM.EN set on some ports only.

    A lone packet has equal depths, both 0 (review row T4); the trailer takes the FCS's place, the flag is on
    the first beat and only ports with the enable stamp (T5)."""
    env = TelemEnv(dut, seed=701)
    ports = env.num_ports
    telem_ports = (0,) if ports == 1 else (0, 2)

    async def body():
        await env.start(telem_ports=telem_ports)
        if len(dut.host_tuser) != 96:
            env.error(f"host_tuser is {len(dut.host_tuser)} bits wide, 96 expected")

        # reserved bits read as zero
        await env.write(telem_reg(0), 0xFFFFFFFF)
        value = await env.read(telem_reg(0))
        if value != 1:
            env.error(f"TELEM of port 0 reads 0x{value:08x} after a write of ones, 0x1 expected")
        for port in range(ports):
            value = await env.read(telem_reg(port))
            if value != int(port in telem_ports):
                env.error(f"TELEM of port {port} reads 0x{value:08x}")

        start = len(env.stamps)
        first_pass = None
        for passes in range(2 if ports == 1 else 1):
            if passes:
                first_pass = len(env.stamps)
                await env.write(telem_reg(0), 0)
            for length in LENGTHS:
                kinds = [length_frames(length, QPNS[port], length) for port in range(ports)]
                for index in range(max(len(frames) for frames in kinds)):
                    for port in range(ports):
                        if index < len(kinds[port]):
                            lone(env.queue_frame(kinds[port][index], port))
                    await env.wait_idle()
                    while env.pending():
                        await ClockCycles(dut.clk, 16)
        await env.finish_ports(qpns=QPNS[:ports])

        stamps = env.summary(start, "length classes")[:None if first_pass is None else first_pass - start]
        expected = sum(len(length_frames(length, QPNS[0], length)) for length in LENGTHS) * len(telem_ports)
        if len(stamps) != expected:
            env.error(f"{len(stamps)} stamped packets, {expected} expected")
        for stamp in stamps:
            if stamp.meta.port not in telem_ports:
                env.error(f"a packet of port {stamp.meta.port} is stamped with TELEM.EN clear")
            if (stamp.enq, stamp.deq) != (0, 0):
                env.error(f"lone packet of {stamp.meta.length} bytes on port {stamp.meta.port}: depths "
                          f"{stamp.enq} and {stamp.deq}, 0 and 0 expected")
            if stamp.bounds is None or stamp.bounds.enq.high or stamp.bounds.deq.high:
                env.error(f"packet of {stamp.meta.length} bytes on port {stamp.meta.port} is not alone in its "
                          f"window: {stamp.bounds}")
        classes = {stamp.meta.length for stamp in stamps}
        if classes != set(LENGTHS):
            env.error(f"stamped lengths {sorted(classes)}")

    await watchdog(body(), 900000)


def fill_frames(rng, port, index, non_ip):
    """IP frames charged the cells they are stored in, on three priorities, and frames that are not IP."""
    qpn = QPNS[port]
    pick = rng.random()
    length = rng.choice([rng.choice(LENGTHS[:-1]), rng.randint(60, 1600), rng.randint(60, 4000)])
    if non_ip and pick < 0.3:
        return packets.raw_l2(length, seed=index)
    if pick < 0.6:
        return packets.roce_sized(qpn, length, psn=index)
    if pick < 0.8:
        length = max(length, len(packets.roce(qpn, tags=tag(3))))
        return packets.roce_sized(qpn, length, psn=index, tags=tag(3))
    return packets.udp_sized(length, seed=index)


async def fill_and_drain(env, rng, count, non_ip, busy):
    """A filling sequence with the host stalled, then a draining one with arrivals stopped."""
    await env.block_output()
    env.telem_exact_enq = not non_ip
    for index in range(count):
        for port in range(env.num_ports):
            env.queue_frame(fill_frames(rng, port, index, non_ip), port)
    await env.settle()
    env.telem_exact_enq = False
    env.mark_drain()
    await env.release_output(rng, busy)


@cocotb.test()
async def fill_and_drain_exact(dut):
    """Depths of queues filled behind a stalled host and drained with arrivals stopped, on every port at once.

    Both depths are exact for IP frames; with frames that are not IP the dequeue depth still is."""
    env = TelemEnv(dut, seed=702)
    rng = random.Random(702)
    ports = env.num_ports

    async def body():
        await env.start()
        start = len(env.stamps)
        await fill_and_drain(env, rng, 24, non_ip=False, busy=0.0)
        await fill_and_drain(env, rng, 24, non_ip=False, busy=0.5)
        first = env.summary(start, "IP frames")
        middle = len(env.stamps)
        await fill_and_drain(env, rng, 24, non_ip=True, busy=0.3)
        second = env.summary(middle, "with frames that are not IP")
        await env.finish_ports(qpns=QPNS[:ports])

        exact = [stamp for stamp in first if stamp.meta.qpn != FILLER_QPN]
        if len(exact) != 2 * 24 * ports or any(stamp.enq_exact is None or stamp.deq_exact is None
                                                for stamp in exact):
            env.error(f"{len(exact)} stamped packets in the IP rounds, {2 * 24 * ports} with both depths exact "
                      "expected")
        if not any(stamp.enq > 0 for stamp in exact) or not any(stamp.deq > 0 for stamp in exact):
            env.error("no queue of the IP rounds was deeper than its packet")
        if sum(stamp.deq_exact is not None for stamp in second) < 24 * ports:
            env.error("the round with frames that are not IP has too few exact dequeue depths")

    await watchdog(body(), 1500000)


@cocotb.test()
async def one_cell_frames_and_prompt_pick(dut):
    """One-cell frames behind a stalled host, exact both ways, and frames that are not IP picked as soon as
    they commit (review row T2): exact values are checked only where the specification makes them exact."""
    env = TelemEnv(dut, seed=703)
    rng = random.Random(703)
    ports = env.num_ports

    async def body():
        await env.start()
        start = len(env.stamps)
        await env.block_output()
        env.telem_exact_enq = True
        for index in range(40):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], 60, psn=index), port)
        await env.settle()
        env.telem_exact_enq = False
        env.mark_drain()
        await env.release_output()
        stamps = env.summary(start, "one-cell frames")
        for port in range(ports):
            depths = [(stamp.enq, stamp.deq) for stamp in stamps
                      if stamp.meta.port == port and stamp.meta.qpn == QPNS[port]]
            if depths != [(index, 39 - index) for index in range(40)]:
                env.error(f"port {port}: one-cell depths {depths[:6]}..., (0, 39), (1, 38)... expected")

        # a lone frame that is not IP is picked in the cycles its surplus leaves the counters
        middle = len(env.stamps)
        for index in range(24):
            length = rng.choice((60, 61, 64, 100, 127, 128, 500, 1500))
            for port in range(ports):
                lone(env.queue_frame(packets.raw_l2(length, seed=index), port))
            await env.wait_idle()
            while env.pending():
                await RisingEdge(dut.clk)
        picked = env.summary(middle, "lone frames that are not IP")
        if any((stamp.enq, stamp.deq) != (0, 0) for stamp in picked):
            env.error(f"lone frames that are not IP: depths {[(stamp.enq, stamp.deq) for stamp in picked][:8]}")

        # back to back with the host free, held to their windows only
        env.host.set_pause_generator(random_pause(rng, 0.2))
        for index in range(60):
            for port in range(ports):
                frame = packets.raw_l2(rng.randint(60, 300), seed=index) if index % 2 else \
                    packets.roce_sized(QPNS[port], 60, psn=100 + index)
                env.queue_frame(frame, port)
        await env.wait_idle()
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 600000)


@cocotb.test()
async def override_to_idle_priority(dut):
    """A QP received on priority 0 and scheduled from the idle priority 5, and one received on priority 3 and
    scheduled from priority 0, under host stalls: both depths are those of the accounting queue (review row
    T1), exact while each accounting queue is in one scheduling queue."""
    env = TelemEnv(dut, seed=704)
    rng = random.Random(704)
    ports = env.num_ports
    moved = [0x001D10 + port for port in range(ports)]
    crossed = [0x001D20 + port for port in range(ports)]

    async def body():
        await env.start()
        for port in range(ports):
            await env.qp_install(moved[port], ovr_en=True, ovr_prio=5)
            await env.qp_install(crossed[port], ovr_en=True, ovr_prio=0)
        start = len(env.stamps)

        for busy in (0.0, 0.6):
            await env.block_output()
            env.telem_exact_enq = True
            for index in range(16):
                for port in range(ports):
                    length = rng.randint(60, 2000)
                    env.queue_frame(packets.roce_sized(moved[port], length, psn=index), port)
                    length = max(rng.randint(60, 2000), 66)
                    env.queue_frame(packets.roce_sized(crossed[port], length, psn=index, tags=tag(3)),
                                    port)
            await env.settle()
            env.telem_exact_enq = False
            env.mark_drain()
            await env.release_output(rng, busy)
        stamps = env.summary(start, "override")
        for stamp in stamps:
            if stamp.meta.qpn in moved and (stamp.meta.qprio, stamp.meta.aprio) != (5, 0):
                env.error(f"moved QP packet scheduled {stamp.meta.qprio}, received {stamp.meta.aprio}")
        overridden = [stamp for stamp in stamps if stamp.meta.qpn in moved + crossed]
        if len(overridden) != 2 * 32 * ports or any(stamp.enq_exact is None or stamp.deq_exact is None
                                                     for stamp in overridden):
            env.error(f"{len(overridden)} override packets stamped with exact depths, {2 * 32 * ports} expected")

        # an accounting queue split over two scheduling queues, with plain and moved packets: windows only
        middle = len(env.stamps)
        await env.block_output()
        for index in range(20):
            for port in range(ports):
                qpn = moved[port] if index % 2 else QPNS[port]
                env.queue_frame(packets.roce_sized(qpn, rng.randint(60, 3000), psn=50 + index), port)
        await env.settle()
        await env.release_output(rng, 0.5)
        env.summary(middle, "split accounting queue")
        await env.finish_ports(qpns=QPNS[:ports] + tuple(moved) + tuple(crossed))

    await watchdog(body(), 1500000)


@cocotb.test()
async def queue_near_global_cap(dut):
    """One queue filled behind a stalled host until the global cap drops its frames: the depths stay below
    their saturation, which the cap keeps out of reach, and are exact both ways."""
    env = TelemEnv(dut, seed=705)

    async def body():
        # the pool and threshold are set past the cap, so that the cap decides
        await env.start(shared_pool=0x7FFF, alpha=7)
        start = len(env.stamps)
        await env.block_output()
        env.telem_exact_enq = True
        records = []
        while True:
            record = env.queue_frame(packets.roce_sized(QPNS[0], 9000, psn=len(records)), 0)
            records.append(record)
            while record.outcome is None:
                await RisingEdge(dut.clk)
            if not record.outcome.admitted:
                break
        await env.settle()
        env.telem_exact_enq = False
        cap = env.model.drop_stats[0]["CAP"]
        charged = env.model.charged_total
        env.log.info("%d frames admitted, %d cells charged, %d cap drops", len(records) - 1, charged, cap)
        if cap != 1 or charged + 2 + records[0].outcome.meta.cells <= CAP_CELLS:
            env.error(f"the last frame is not a clear cap drop: {cap} drops with {charged} cells charged")
        env.mark_drain()
        await env.release_output()
        await env.finish_ports(qpns=QPNS[:env.num_ports])

        stamps = [stamp for stamp in env.summary(start, "near the cap") if stamp.meta.qpn == QPNS[0]]
        largest = max(stamp.enq for stamp in stamps)
        cells = records[0].outcome.meta.cells
        if largest != cells * (len(records) - 2) or largest >= telem.DEPTH_MAX:
            env.error(f"largest ENQ_DEPTH {largest}, {cells * (len(records) - 2)} expected below saturation")
        if max(stamp.deq for stamp in stamps) != largest:
            env.error("the first packet's DEQ_DEPTH is not the rest of the queue")

    await watchdog(body(), 3000000)


@cocotb.test()
async def uncorrectable_error_stamped(dut):
    """A packet with a double-bit error in a stored cell is delivered with bit 95 and its trailer."""
    env = TelemEnv(dut, seed=706)
    rng = random.Random(706)
    ports = env.num_ports

    async def body():
        await env.start()
        env.keep_delivered = True
        start = len(env.stamps)
        await env.block_output()
        env.telem_exact_enq = True
        victims = []
        for port in range(ports):
            env.queue_frame(packets.roce_sized(QPNS[port], 300, psn=1), port)
            victim = packets.roce(QPNS[port], psn=2, payload=victim_payload(port, 1500))
            victims.append(env.queue_frame(victim, port))
            env.queue_frame(packets.roce_sized(QPNS[port], 700, psn=3), port)
        await env.settle()
        env.telem_exact_enq = False

        record = victims[0]
        data = record.outcome.data
        cells = [data[64 * index:64 * index + 64] for index in range(2, len(data) // 64)]
        found = find_cells(dut, cells)
        if len(found) != len(cells):
            env.error(f"{len(found)} of {len(cells)} victim cells found in the data banks")
        else:
            pick = rng.choice(sorted(found))
            bank, row = found[pick]
            word = rng.randrange(8)
            bits = rng.sample(range(64), 2)
            flip(dut.u_buf.g_bank[bank].u_ram.mem[row], [WORD_BITS * word + bit for bit in bits])
            cell = pick + 2
            env.loose[id(record.outcome)] = (64 * cell + 8 * word, 64 * cell + 8 * word + 8)
            record.outcome.meta.ecc = True
            env.model.global_stats["ECC_UNCORRECTABLE"] += 1
            env.model.int_status |= 1 << regs.INT_ECC_UNCORRECTABLE

        env.mark_drain()
        await env.release_output()
        await env.finish_ports(qpns=QPNS[:ports])
        stamps = env.summary(start, "uncorrectable error")
        flagged = [stamp for stamp in stamps if stamp.meta.ecc]
        if len(flagged) != 1 or flagged[0].meta.port != 0 or flagged[0].meta.psn != 2:
            env.error(f"{len(flagged)} stamped packets with bit 95, the victim of port 0 expected")
        elif (flagged[0].enq, flagged[0].deq) != (5, 11):
            # 300 bytes are charged 5 cells and 700 bytes 11
            env.error(f"victim depths {flagged[0].enq} and {flagged[0].deq}, 5 and 11 expected")

    await watchdog(body(), 600000)


def zero_udp_checksum(frame):
    """IPv4 frame with its UDP checksum left out, which the ICRC does not cover."""
    data = bytearray(frame)
    data[14 + 20 + 6:14 + 20 + 8] = b"\x00\x00"
    return bytes(data)


@cocotb.test()
async def ce_rewrite_stamped(dut):
    """CE rewrites, with the incremental checksum wrapping, in stamped packets: the IPv4 checksum, the UDP
    checksum and the ICRC still hold over the bytes before the trailer."""
    env = TelemEnv(dut, seed=707)
    ports = env.num_ports
    checksums = (0x0000, 0x0001, 0x0003, 0xFFFE, 0xFFFD, 0x8000)

    async def body():
        queue_regs = {}
        for port in range(ports):
            for prio in (0, NON_ROCE_PRIO):
                queue_regs[(port, prio, regs.Q_ECN_MIN)] = 0
                queue_regs[(port, prio, regs.Q_ECN_MAX)] = 0
        await env.start(queue_regs=queue_regs)
        env.keep_delivered = True
        start = len(env.stamps)
        await env.block_output()
        env.telem_exact_enq = True
        psn = 0
        for port in range(ports):
            env.queue_frame(packets.roce_sized(QPNS[port], 200, psn=psn), port)
            env.queue_frame(packets.udp_sized(200), port)
            for checksum in checksums:
                for ecn in (1, 2):
                    for roce in (True, False):
                        frame = zero_udp_checksum(ip_with_checksum(checksum, ecn, roce, QPNS[port], psn))
                        env.queue_frame(frame, port)
                        psn += 1
            for ipv in (4, 6):
                env.queue_frame(packets.roce_sized(QPNS[port], 1000, psn=psn, ipv=ipv, ecn=2), port)
                env.queue_frame(packets.udp_sized(1000, ipv=ipv, ecn=1), port)
                psn += 1
        await env.settle()
        env.telem_exact_enq = False
        env.mark_drain()
        await env.release_output()
        await env.finish_ports(qpns=QPNS[:ports])
        stamps = env.summary(start, "CE rewrite")
        marked = [stamp for stamp in stamps if stamp.meta.mark]
        expected = (len(checksums) * 4 + 4) * ports
        if len(marked) != expected:
            env.error(f"{len(marked)} stamped packets marked CE, {expected} expected")

    await watchdog(body(), 600000)


@cocotb.test()
async def qp_removed_while_buffered(dut):
    """Packets of a QP removed while they are buffered keep their stamp and the depths of their queue."""
    env = TelemEnv(dut, seed=708)
    rng = random.Random(708)
    ports = env.num_ports

    async def body():
        await env.start()
        start = len(env.stamps)
        await env.block_output()
        env.telem_exact_enq = True
        for index in range(10):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 2500), psn=index), port)
        await env.settle()
        env.telem_exact_enq = False
        for port in range(ports):
            await env.qp_remove(QPNS[port])
        # frames for the removed QPs are unknown and stamp nothing
        for port in range(ports):
            env.queue_frame(packets.roce_sized(QPNS[port], 400, psn=99), port)
        await env.settle()
        env.mark_drain()
        await env.release_output()
        await env.finish_ports(qpns=QPNS[:ports])
        stamps = [stamp for stamp in env.summary(start, "removed QP") if stamp.meta.qpn in QPNS]
        if len(stamps) != 10 * ports or any(stamp.meta.psn == 99 for stamp in stamps):
            env.error(f"{len(stamps)} packets of removed QPs stamped, {10 * ports} expected")
        unknown = sum(env.model.port_stats[port]["DROP_UNKNOWN_QP"] for port in range(ports))
        if unknown != ports:
            env.error(f"the model counts {unknown} unknown QP drops")

    await watchdog(body(), 600000)


@cocotb.test()
async def storm_drop_mode(dut):
    """A lossless queue put in drop mode by the storm watchdog: its dropped frames stamp nothing, and its
    buffered packets are stamped as usual."""
    env = TelemEnv(dut, seed=709)
    ports = env.num_ports
    prio = 4
    watchdog_us = 3

    async def body():
        env.lossless = True
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, prio, regs.Q_XOFF)] = 20
            queue_regs[(port, prio, regs.Q_XON)] = 5
        cfg = (NON_ROCE_PRIO << 1) | (1 << (8 + prio))
        await env.start(queue_regs=queue_regs, port_regs={regs.P_CFG: cfg, regs.P_HEADROOM: 2000})
        start = len(env.stamps)
        await env.write(regs.WATCHDOG_TIME, watchdog_us)
        await env.block_output()
        env.telem_exact_enq = True
        for index in range(6):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], 1500, psn=index, tags=tag(prio)), port)
        await env.settle(100)
        env.telem_exact_enq = False
        for port in range(ports):
            if not env.model.queues[8 * port + prio].xoff:
                env.error(f"port {port}: the model has the lossless queue out of XOFF")

        storms = 0
        for _ in range(4 * watchdog_us):
            await ClockCycles(dut.clk, 333)
            storms = await env.read64(regs.global_stat("STORM"))
            if storms >= ports:
                break
        if storms != ports:
            env.error(f"STORM {storms} after {4 * watchdog_us} us in XOFF, {ports} expected")
        for port in range(ports):
            env.model.storm(port, prio)
        await env.write(regs.WATCHDOG_TIME, 0)
        dropped = []
        for port in range(ports):
            for index in range(2):
                dropped.append(env.queue_frame(packets.roce_sized(QPNS[port], 300, psn=10 + index,
                                                                  tags=tag(prio)), port))
        await env.settle()
        if any(record.outcome.reason != "DROPMODE" for record in dropped):
            env.error(f"the model gives {[record.outcome.reason for record in dropped]} in drop mode")
        env.mark_drain()
        await env.release_output()
        await ClockCycles(dut.clk, 300)
        status = await env.read(regs.INT_STATUS)
        if not status >> regs.INT_STORM & 1:
            env.error(f"INT_STATUS 0x{status:02x} without STORM")
        await env.write(regs.INT_STATUS, 1 << regs.INT_STORM)
        env.model.int_status = 0
        env.count_pfc()
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)
        stamps = [stamp for stamp in env.summary(start, "drop mode") if stamp.meta.aprio == prio]
        if len(stamps) != 6 * ports or any(stamp.meta.psn >= 10 for stamp in stamps):
            env.error(f"{len(stamps)} packets of the queue in drop mode stamped, {6 * ports} buffered")

    await watchdog(body(), 600000)


async def reset_now(env, access=None):
    """Reset with frames in flight, and a register access started in the first cycle after reset."""
    dut = env.dut
    for queue in env.queues:
        queue.frames.clear()
    env.in_reset = True
    env.port_up = False
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    env.expected.clear()
    env.credit_queue.clear()
    env.cnp_seen.clear()
    env.host_timing.clear()
    env.model.reset()
    dut.rst_n.value = 1
    env.reset_cycle = env.cycle
    env.in_reset = False
    task = cocotb.start_soon(access()) if access is not None else None
    await ClockCycles(dut.clk, 1)
    return task


async def configure_after_reset(env):
    ports = env.num_ports
    await env.wait_init()
    await env.write(regs.SHARED_POOL, 14000)
    for port in range(ports):
        for prio in range(8):
            await env.write(regs.queue_reg(port, prio, regs.Q_ALPHA), 3)
            await env.write(regs.queue_reg(port, prio, regs.Q_FLOOR), 32)
        await env.write(regs.port_reg(port, regs.P_CFG), NON_ROCE_PRIO << 1)
    await env.write(regs.STRICT_MASK, 1 << FILLER_PRIO)
    await env.write(regs.COMMIT, 1)
    for qpn in QPNS[:ports]:
        await env.qp_install(qpn)
    await env.qp_install(FILLER_QPN, ovr_en=True, ovr_prio=FILLER_PRIO)
    await env.enable_ports((1 << ports) - 1)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset with stamped packets buffered and frames arriving: TELEM reads 0 in the first access after reset,
    packets are unstamped until it is written again, and a write started in the first cycle after reset
    takes effect."""
    env = TelemEnv(dut, seed=710)
    rng = random.Random(710)
    ports = env.num_ports

    async def body():
        await env.start()
        env.host.set_pause_generator(random_pause(rng, 0.7))
        for index in range(30):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 3000), psn=index), port)
        while sum(len(queue.frames) for queue in env.queues) > 10 * ports:
            await ClockCycles(dut.clk, 16)
        stamped_before = len(env.stamps)
        if not stamped_before:
            env.error("no stamped packet before the reset")

        # a read in the first cycle after reset
        read = await reset_now(env, lambda: env.read_resp(telem_reg(ports - 1)))
        env.host.clear_pause_generator()
        env.host.pause = False
        value, resp = await read
        if value != 0 or resp != RESP_OKAY:
            env.error(f"TELEM read in the first cycle after reset: 0x{value:08x} response {resp}")
        await configure_after_reset(env)
        for port in range(ports):
            value = await env.read(telem_reg(port))
            if value:
                env.error(f"TELEM of port {port} reads 0x{value:08x} after reset")
        start = len(env.stamps)
        for index in range(6):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 1500), psn=100 + index), port)
        await env.wait_idle()
        while env.pending():
            await ClockCycles(dut.clk, 16)
        if len(env.stamps) != start:
            env.error(f"{len(env.stamps) - start} packets stamped after reset before TELEM was written")
        for port in range(ports):
            await env.telem_enable(port, 1)
        for index in range(6):
            for port in range(ports):
                lone(env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 1500), psn=200 + index), port))
            await env.wait_idle()
            while env.pending():
                await ClockCycles(dut.clk, 16)
        if len(env.stamps) - start != 6 * ports:
            env.error(f"{len(env.stamps) - start} packets stamped after the write, {6 * ports} expected")

        # a write of TELEM started in the first cycle after a second reset
        env.host.set_pause_generator(random_pause(rng, 0.7))
        for index in range(20):
            for port in range(ports):
                env.queue_frame(packets.udp_sized(rng.randint(60, 2000), seed=index), port)
        await ClockCycles(dut.clk, 200)
        write = await reset_now(env, lambda: env.telem_enable(0, 1))
        env.host.clear_pause_generator()
        env.host.pause = False
        await write
        await configure_after_reset(env)
        value = await env.read(telem_reg(0))
        if value != 1:
            env.error(f"TELEM of port 0 reads 0x{value:08x} after its write in the first cycle after reset")
        start = len(env.stamps)
        for index in range(6):
            for port in range(ports):
                env.queue_frame(packets.roce_sized(QPNS[port], rng.randint(60, 1500), psn=300 + index), port)
        await env.finish_ports(qpns=QPNS[:ports])
        stamps = env.stamps[start:]
        if len(stamps) != 6 or any(stamp.meta.port for stamp in stamps):
            env.error(f"{len(stamps)} packets stamped after the second reset, the 6 of port 0 expected")

    await watchdog(body(), 900000)


@cocotb.test()
async def enable_written_while_buffered(dut):
    """TELEM.EN written while packets of the port wait in the buffer and in the host output: packets offered
    before the write's bvalid keep the old value, those offered after 24 more host beats take the new one, and
    those between take either, whole."""
    env = TelemEnv(dut, seed=711)
    rng = random.Random(711)
    ports = env.num_ports
    port = ports - 1

    async def body():
        await env.start(telem_ports=())
        counts = {"old": 0, "new": 0, "either": 0}
        for round_index, value in enumerate((1, 0, 1, 0, 1)):
            env.host.pause = True
            env.credit_hold = True
            for index in range(30):
                for source in range(ports):
                    env.queue_frame(packets.roce_sized(QPNS[source], rng.choice((60, 124, 200, 700)),
                                                       psn=100 * round_index + index), source)
            await env.settle(100 if round_index % 2 else 400)
            seen = env.received
            first = len(env.offered)
            start = len(env.stamps)
            await env.write(telem_reg(port), value)
            write = env.model.telem.enable.writes[port][-1]
            await env.release_output(rng, 0.4 if round_index % 2 else 0.0)
            if env.received - seen != 30 * ports:
                env.error(f"round {round_index}: {env.received - seen} packets delivered")
            for stamp in env.stamps[start:]:
                if stamp.meta.port != port:
                    env.error(f"a packet of port {stamp.meta.port} is stamped, only port {port} is written")
            # the packets of the port by their first offer against the write
            for offer, source, _stamped in env.offered[first:]:
                if source != port:
                    continue
                if offer < write.cycle:
                    counts["old"] += 1
                elif write.settled is not None and offer > write.settled:
                    counts["new"] += 1
                else:
                    counts["either"] += 1
        env.log.info("packets of port %d by the enable rule: %s", port, counts)
        if not counts["old"] or not counts["new"]:
            env.error(f"the writes found no packet on one side: {counts}")
        await env.finish_ports(qpns=QPNS[:ports])

    await watchdog(body(), 900000)


@cocotb.test()
async def every_port_at_once(dut):
    """Random frames on every port at once, with the enable changed on some ports while traffic runs and the
    host stalling: every trailer is held to its window."""
    env = TelemEnv(dut, seed=712)
    rng = random.Random(712)
    ports = env.num_ports
    qpns = list(QPNS[:ports])

    async def body():
        await env.start()
        start = len(env.stamps)
        env.host.set_pause_generator(random_pause(rng, 0.3))
        for index in range(240):
            for port in range(ports):
                env.queue_frame(random_frame(rng, qpns, index), port)
        while any(queue.frames for queue in env.queues):
            await ClockCycles(dut.clk, rng.randint(200, 1500))
            port = rng.randrange(ports)
            await env.telem_enable(port, int(rng.random() < 0.7))
        await env.wait_idle()
        await env.finish_ports(qpns=qpns)
        stamps = env.summary(start, "every port")
        if len({stamp.meta.port for stamp in stamps}) != ports:
            env.error("not every port has stamped packets")

    await watchdog(body(), 1500000)
