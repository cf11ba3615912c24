"""MAC control frames: classes, pause events and their timing, disabled ports, sync and a full cell queue."""

import zlib

import cocotb
from cocotb.triggers import FallingEdge
from scapy.contrib.mac_control import MACControlClassBasedFlowControl, MACControlPause
from scapy.layers.l2 import Dot1Q, Ether

from ctrl_reference import PFC_GROUP, PRIOS, control_outcome, data_outcome, is_control
from ingress_bench import EV_COUNT, EV_FCS, EV_NAMES, EV_RUNT, EV_SYNC, IngressBench, compare, expected_cells, frame_bytes

QUEUE_DEPTH = {512: 4, 128: 128}


def mac_text(value):
    return ":".join(f"{byte:02x}" for byte in value)


def with_fcs(body, length):
    """Pads or cuts a frame body to `length` bytes including a 4-byte FCS; a runt keeps its header bytes."""
    if length < 64:
        return body[:length]
    body = body.ljust(length - 4, b"\x00")[:length - 4]
    return body + zlib.crc32(body).to_bytes(4, "little")


def pfc_frame(rng, destination=PFC_GROUP, vector=None, times=None, opcode=0x0101, length=64):
    if vector is None:
        vector = rng.randrange(1 << 16)
    if times is None:
        times = [rng.choice((0, 1, 0xFFFF, rng.randrange(1 << 16))) for _ in range(PRIOS)]
    fields = {f"c{prio}_enabled": (vector >> prio) & 1 for prio in range(PRIOS)}
    fields.update({f"c{prio}_pause_time": times[prio] for prio in range(PRIOS)})
    packet = Ether(dst=mac_text(destination), src="02:00:5e:10:00:01") / MACControlClassBasedFlowControl(
        _reserved=vector >> 8, **fields)
    body = bytearray(bytes(packet))
    body[14:16] = opcode.to_bytes(2, "big")
    extra = bytes(rng.randrange(256) for _ in range(max(0, length - 64)))
    return with_fcs(bytes(body) + extra, length)


def pause_8023x(length=64):
    packet = Ether(dst=mac_text(PFC_GROUP), src="02:00:5e:10:00:02") / MACControlPause(pause_time=0x1234)
    return with_fcs(bytes(packet), length)


def data_frame(rng, length):
    frame = bytearray(frame_bytes(rng, length))
    if length >= 14 and frame[12:14] == b"\x88\x08":
        frame[13] = 0x00
    return bytes(frame)


def tagged_control_type(rng, length=80):
    """A tagged frame with EtherType 0x8808 after its tag, which is a data frame."""
    packet = Ether(dst=mac_text(PFC_GROUP), src="02:00:5e:10:00:03") / Dot1Q(vlan=5, type=0x8808)
    return with_fcs(bytes(packet) + bytes(rng.randrange(256) for _ in range(20)), length)


class PortPlan:
    """Frames sent to one port, with what the specification expects of each."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.items = []

    def send(self, frame, tuser=False, gap_after=0, beat_gap_rate=0.0, enabled=True):
        item = self.bench.send(self.port, frame, tuser, gap_after, beat_gap_rate)
        self.items.append((item, enabled))
        return item

    def check(self, max_frame=9216):
        bench = self.bench
        port = self.port
        mac_addr = bench.mac_addr[port]
        want_cells, want_events, want_log = [], [0] * EV_COUNT, []
        outcomes = {"runt": 0, "fcs": 0, "pause": 0, "discard": 0}
        for item, enabled in self.items:
            assert item.done_cycle is not None, f"port {port}: a frame was not sent"
            if is_control(item.data, bench.beat_bytes):
                kind, record = control_outcome(item.data, item.tuser, mac_addr)
                want_log.append((item.done_cycle + 1, kind, record))
                outcomes[kind] += 1
                if kind == "runt":
                    want_events[EV_RUNT] += 1
                elif kind == "fcs":
                    want_events[EV_FCS] += 1
            elif enabled:
                cells, events = expected_cells(item.data, max_frame, item.tuser)
                want_cells += cells
                for index, value in enumerate(events):
                    want_events[index] += value
                kind = data_outcome(item.data, item.tuser, max_frame)
                if kind:
                    want_log.append((item.done_cycle + 1, kind, None))
        compare(port, bench.take_cells(port), want_cells)
        got_events = bench.take_events(port)
        assert got_events == want_events, (f"port {port}: events {dict(zip(EV_NAMES, got_events))}, "
                                           f"expected {dict(zip(EV_NAMES, want_events))}")
        got_log = bench.ctrl_log[port]
        bench.ctrl_log[port] = []
        for index, (got, want) in enumerate(zip(got_log, want_log)):
            assert got == want, f"port {port} outcome {index}: {got}, expected {want}"
        assert len(got_log) == len(want_log), (f"port {port}: {len(got_log)} outcomes, expected {len(want_log)}: "
                                               f"{got_log[len(want_log):][:4]} / {want_log[len(got_log):][:4]}")
        self.items = []
        return outcomes


async def synced(dut, seed, enable=True):
    """Reset, one data frame per port to find the frame boundary, the port addresses, then the enable."""
    bench = IngressBench(dut, seed)
    await bench.start(port_en=0)
    for port in range(bench.num_ports):
        bench.mac_addr[port] = 0x02_00_00_00_00_00 | bench.rng.randrange(1 << 40)
        bench.send(port, data_frame(bench.rng, 70))
    bench.apply()
    await bench.drain()
    for port in range(bench.num_ports):
        assert bench.take_cells(port) == []
        assert bench.take_events(port) == [0] * EV_COUNT
        assert bench.ctrl_log[port] == []
    if enable:
        bench.set_port_en((1 << bench.num_ports) - 1)
    return bench


def class_mix(bench, port):
    """Control frames of every class, the data frames that look like them, and plain data frames."""
    rng = bench.rng
    own = bench.mac_addr[port].to_bytes(6, "big")
    other = bench.mac_addr[(port + 1) % bench.num_ports] ^ (1 << 20)
    flipped = bytes([own[0], own[1], own[2], own[3], own[4], own[5] ^ 0x01])
    frames = [
        (pfc_frame(rng), False),
        (pfc_frame(rng, destination=own), False),
        (pfc_frame(rng, vector=0xFF00), False),
        (pfc_frame(rng, vector=0xFFFF, times=[0] * PRIOS), False),
        (pfc_frame(rng, vector=0x00FF, times=[0xFFFF] * PRIOS), False),
        (pfc_frame(rng, vector=0x0055, times=[1, 2, 3, 4, 5, 6, 7, 8]), False),
        (pause_8023x(), False),
        (pfc_frame(rng, opcode=0x0001), False),
        (pfc_frame(rng, opcode=0x0102), False),
        (pfc_frame(rng, opcode=0x0100), False),
        (pfc_frame(rng, destination=flipped), False),
        (pfc_frame(rng, destination=other.to_bytes(6, "big")), False),
        (pfc_frame(rng, destination=bytes.fromhex("0180c2000002")), False),
        (pfc_frame(rng, destination=bytes.fromhex("ffffffffffff")), False),
        (pfc_frame(rng, length=65), False),
        (pfc_frame(rng, length=68), False),
        (pfc_frame(rng, length=128), False),
        (pfc_frame(rng, length=129), False),
        (pfc_frame(rng, length=1500), False),
        (pfc_frame(rng), True),
        (pfc_frame(rng, opcode=0x0001), True),
        (pfc_frame(rng, length=1500), True),
        (pfc_frame(rng, length=63), True),
        (data_frame(rng, 13), False),
        (tagged_control_type(rng), False),
        (data_frame(rng, 64), False),
        (data_frame(rng, 65), False),
        (data_frame(rng, 300), True),
    ]
    frames += [(pfc_frame(rng, length=length), False) for length in (14, 15, 16, 17, 20, 33, 34, 47, 48, 49, 60, 63)]
    frames += [(pfc_frame(rng, destination=rng.choice((PFC_GROUP, own))), False) for _ in range(12)]
    rng.shuffle(frames)
    return frames


async def wait_accepted(bench, item):
    while not item.accepted:
        await FallingEdge(bench.dut.clk)


@cocotb.test()
async def ctrl_frame_classes(dut):
    """Every class of control frame among data frames, each outcome in the cycle after its last beat's edge."""
    bench = await synced(dut, 21)
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]
    for plan in plans:
        for _ in range(3):
            plan.send(data_frame(bench.rng, bench.rng.randrange(64, 400)))
        for frame, tuser in class_mix(bench, plan.port):
            plan.send(frame, tuser, gap_after=bench.rng.randrange(3), beat_gap_rate=bench.rng.choice((0.0, 0.3)))
        for _ in range(3):
            plan.send(data_frame(bench.rng, bench.rng.randrange(64, 400)))
    await bench.drain()
    for plan in plans:
        outcomes = plan.check()
        assert min(outcomes.values()) > 0, f"port {plan.port}: a class was not reached: {outcomes}"


@cocotb.test()
async def ctrl_back_to_back(dut):
    """64-byte PFC frames at the full beat rate on every port at once, with data frames between some."""
    bench = await synced(dut, 22)
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]
    for plan in plans:
        for index in range(160):
            if index % 23 == 22:
                plan.send(data_frame(bench.rng, bench.rng.choice((64, 65, 128))))
            else:
                plan.send(pfc_frame(bench.rng))
    await bench.drain()
    for plan in plans:
        outcomes = plan.check()
        assert outcomes["pause"] >= 150


@cocotb.test()
async def ctrl_disabled_port(dut):
    """A disabled port acts on and counts control frames as an enabled one, and discards its data frames."""
    bench = await synced(dut, 23, enable=False)
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]
    for plan in plans:
        for frame, tuser in class_mix(bench, plan.port):
            plan.send(frame, tuser, gap_after=bench.rng.randrange(2), enabled=False)
    await bench.drain()
    for plan in plans:
        outcomes = plan.check()
        assert min(outcomes.values()) > 0


@cocotb.test()
async def ctrl_enable_mid_frame(dut):
    """Disabling or enabling a port inside a control frame does not change the frame's outcome."""
    bench = await synced(dut, 24, enable=False)
    full = (1 << bench.num_ports) - 1
    cases = [(64, False, 0x0101), (63, False, 0x0101), (200, False, 0x0101), (1500, True, 0x0101), (64, False, 0x0001)]
    for port in range(bench.num_ports):
        plan = PortPlan(bench, port)
        for start_enabled in (False, True):
            for length, tuser, opcode in cases:
                for delay in (0, 1, 3):
                    bench.set_port_en(full if start_enabled else full & ~(1 << port))
                    item = plan.send(pfc_frame(bench.rng, length=length, opcode=opcode), tuser, beat_gap_rate=0.3)
                    await wait_accepted(bench, item)
                    await bench.wait(delay)
                    bench.set_port_en(full & ~(1 << port) if start_enabled else full)
                    await bench.drain()
        # data frames afterwards, with the port enabled throughout
        bench.set_port_en(full)
        for length in (64, 65, 200):
            plan.send(data_frame(bench.rng, length))
        await bench.drain()
        outcomes = plan.check()
        assert outcomes["pause"] == 6 and outcomes["runt"] == 6 and outcomes["fcs"] == 6 and outcomes["discard"] == 12


async def out_of_sync(dut, seed, port_en):
    bench = IngressBench(dut, seed)
    full = (1 << bench.num_ports) - 1
    await bench.start(port_en=full if port_en else 0)
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]
    tails = []
    for plan in plans:
        length = 64 if plan.port % 2 == 0 else 200
        tails.append(bench.send(plan.port, pfc_frame(bench.rng, length=length), beat_gap_rate=0.2))
        plan.send(pfc_frame(bench.rng), enabled=port_en)
        plan.send(data_frame(bench.rng, 90), enabled=port_en)
    await bench.drain()
    for plan, tail in zip(plans, tails):
        assert tail.done_cycle is not None
        discarded = bench.events[plan.port][EV_SYNC]
        assert discarded == int(port_en), f"port {plan.port}: DISCARD_SYNC {discarded}, expected {int(port_en)}"
        bench.events[plan.port][EV_SYNC] = 0
        outcomes = plan.check()
        assert outcomes["pause"] == 1, f"port {plan.port}: {outcomes}"


@cocotb.test()
async def ctrl_out_of_sync_disabled(dut):
    """A control frame that starts before the first frame boundary is discarded uncounted on a disabled port."""
    await out_of_sync(dut, 25, False)


@cocotb.test()
async def ctrl_out_of_sync_enabled(dut):
    """On an enabled port the same control frame counts once in DISCARD_SYNC; the next one is acted on."""
    await out_of_sync(dut, 26, True)


@cocotb.test()
async def ctrl_queue_full(dut):
    """Control frames are acted on while the port's cell queue and head register are full."""
    bench = await synced(dut, 27)
    depth = QUEUE_DEPTH[bench.mac_w]
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]
    dut.merge_hold.value = (1 << bench.num_ports) - 1
    for plan in plans:
        for _ in range(depth + 1):
            plan.send(data_frame(bench.rng, 64))
        for _ in range(20):
            plan.send(pfc_frame(bench.rng))
    while not all(mac.idle() for mac in bench.macs):
        await FallingEdge(dut.clk)
    await bench.wait(20)
    assert all(not cells for cells in bench.cells.values()), "a cell passed the held merge"
    dut.merge_hold.value = 0
    await bench.drain()
    for plan in plans:
        outcomes = plan.check()
        assert outcomes["pause"] == 20


ZERO_ADDRESS = bytes(6)


def address_mix(bench, port, count=6):
    """PFC frames to the zero address, the group address and the port's address, with their expected outcome."""
    own = bench.mac_addr[port].to_bytes(6, "big")
    frames = []
    for _ in range(count):
        frames.append((pfc_frame(bench.rng, destination=ZERO_ADDRESS, vector=0xFF), "discard"))
        frames.append((pfc_frame(bench.rng, destination=PFC_GROUP), "pause"))
        frames.append((pfc_frame(bench.rng, destination=own, vector=0xFF), "pause" if any(own) else "discard"))
    bench.rng.shuffle(frames)
    return frames


async def send_mix(bench, plans):
    wanted = []
    for plan in plans:
        mix = address_mix(bench, plan.port)
        for frame, _ in mix:
            plan.send(frame, gap_after=bench.rng.randrange(2), beat_gap_rate=bench.rng.choice((0.0, 0.3)))
        wanted.append({kind: sum(1 for _, want in mix if want == kind) for kind in ("pause", "discard")})
    await bench.drain()
    for plan, want in zip(plans, wanted):
        outcomes = plan.check()
        got = {kind: outcomes[kind] for kind in want}
        assert got == want, f"port {plan.port} at address {bench.mac_addr[plan.port]:012x}: {got}, expected {want}"


@cocotb.test()
async def ctrl_zero_address(dut):
    """A PFC frame to 00-00-00-00-00-00 is consumed while the port has no address, after an address is written
    and after it is written back to zero; frames to a written address are acted on, each port on its own."""
    bench = IngressBench(dut, 28)
    await bench.start(port_en=0)
    for port in range(bench.num_ports):
        bench.send(port, data_frame(bench.rng, 70))
    await bench.drain()
    for port in range(bench.num_ports):
        assert bench.take_cells(port) == [] and bench.take_events(port) == [0] * EV_COUNT
        assert bench.ctrl_log[port] == []
    bench.set_port_en((1 << bench.num_ports) - 1)
    plans = [PortPlan(bench, port) for port in range(bench.num_ports)]

    # no address set on any port
    await send_mix(bench, plans)

    # an address on the even ports only
    for port in range(0, bench.num_ports, 2):
        bench.mac_addr[port] = 0x02_00_00_00_00_00 | bench.rng.randrange(1, 1 << 40)
    bench.apply()
    await send_mix(bench, plans)

    # every port set, with port 0 nonzero in only its MAC_LO or only its MAC_HI bits
    for single in (0x0000_0000_0001, 0x0001_0000_0000):
        for port in range(bench.num_ports):
            bench.mac_addr[port] = 0x02_00_00_00_00_00 | bench.rng.randrange(1, 1 << 40)
        bench.mac_addr[0] = single
        bench.apply()
        await send_mix(bench, plans)

    # written back to zero
    for port in range(bench.num_ports):
        bench.mac_addr[port] = 0
    bench.apply()
    await send_mix(bench, plans)
