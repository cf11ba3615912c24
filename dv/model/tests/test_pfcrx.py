import math
import struct
from fractions import Fraction

import pytest
from scapy.contrib.mac_control import MACControlClassBasedFlowControl
from scapy.layers.l2 import Dot1Q, Ether

from kpmodel import KpModel, packets, regs
from kpmodel import pfcrx
from kpmodel.pfcrx import (EITHER, HIGH, LOW, LimitSchedule, PauseTimers, classify, pause_bounds, stuck_bounds,
                           stuck_window)

NO_MAC = bytes(6)
OWN_MAC = bytes.fromhex("02a1b2c3d4e5")


def pfc_wire(times, enables, dst="01:80:c2:00:00:01", opcode=0x0101, length=64, tagged=False):
    fields = {"_op_code": opcode, "_reserved": enables >> 8}
    for prio in range(8):
        fields[f"c{prio}_enabled"] = enables >> prio & 1
        fields[f"c{prio}_pause_time"] = times[prio]
    frame = Ether(dst=dst, src="02:00:00:00:00:a1")
    if tagged:
        frame = Ether(dst=dst, src="02:00:00:00:00:a1", type=0x8100) / Dot1Q(prio=5, vlan=7, type=0x8808)
    body = bytes(frame / MACControlClassBasedFlowControl(**fields))
    body = body[:length - 4].ljust(length - 4, b"\x00")
    return packets.with_fcs(body)


TIMES = (1, 0, 0xFFFF, 7, 0, 300, 2, 0x8000)


def test_classify_rows():
    good = pfc_wire(TIMES, 0xA5)
    acted = classify(good, False, NO_MAC)
    assert acted.kind == pfcrx.ACTED and acted.enables == 0xA5 and acted.times == TIMES
    assert acted.xoff_prios() == [0, 2, 5, 7]
    assert classify(good, True, NO_MAC).kind == pfcrx.FCS
    assert classify(pfc_wire(TIMES, 0xA5, length=60), True, NO_MAC).kind == pfcrx.RUNT
    assert classify(pfc_wire(TIMES, 0xA5, length=68), False, NO_MAC).kind == pfcrx.CONSUMED
    assert classify(pfc_wire(TIMES, 0xA5, opcode=0x0001), False, NO_MAC).kind == pfcrx.CONSUMED
    assert classify(pfc_wire(TIMES, 0xA5, tagged=True), False, NO_MAC).kind == pfcrx.DATA
    assert classify(good, False, NO_MAC, in_sync=False).kind == pfcrx.SYNC
    assert classify(packets.with_fcs(packets.udp_sized(60)), False, NO_MAC).kind == pfcrx.DATA
    # a frame too short to hold an EtherType is a data frame
    assert classify(good[:13], False, NO_MAC).kind == pfcrx.DATA


def test_classify_destination():
    own = pfc_wire(TIMES, 0x01, dst="02:a1:b2:c3:d4:e5")
    assert classify(own, False, OWN_MAC).kind == pfcrx.ACTED
    assert classify(own, False, NO_MAC).kind == pfcrx.CONSUMED
    other = pfc_wire(TIMES, 0x01, dst="02:a1:b2:c3:d4:e6")
    assert classify(other, False, OWN_MAC).kind == pfcrx.CONSUMED
    assert pfcrx.mac_bytes(0x02A1, 0xB2C3D4E5) == OWN_MAC


def test_classify_zero_address():
    zero = pfc_wire(TIMES, 0x01, dst="00:00:00:00:00:00")
    assert classify(zero, False, NO_MAC).kind == pfcrx.CONSUMED
    assert classify(zero, False, OWN_MAC).kind == pfcrx.CONSUMED
    assert classify(pfc_wire(TIMES, 0x01), False, NO_MAC).kind == pfcrx.ACTED


def test_model_zero_address_until_written():
    model = model_with_port(False)
    zero = pfc_wire(TIMES, 0xA5, dst="00:00:00:00:00:00")
    assert model.receive(0, zero).control.kind == pfcrx.CONSUMED
    model.write(regs.port_reg(0, regs.P_MAC_LO), 0xB2C3D4E5)
    model.write(regs.port_reg(0, regs.P_MAC_HI), 0x02A1)
    assert model.receive(0, zero).control.kind == pfcrx.CONSUMED
    own = pfc_wire(TIMES, 0xA5, dst="02:a1:b2:c3:d4:e5")
    assert model.receive(0, own).control.kind == pfcrx.ACTED
    stats = model.port_stats[0]
    assert stats["CTRL_DISCARD"] == 2 and stats["PFC_RX_FRAMES"] == 1


def test_reserved_enable_bits_ignored():
    frame = classify(pfc_wire(TIMES, 0xFF00), False, NO_MAC)
    assert frame.kind == pfcrx.ACTED and frame.enables == 0 and frame.xoff_prios() == []


def model_with_port(enabled):
    model = KpModel(1)
    model.write(regs.SHARED_POOL, 8000)
    model.write(regs.COMMIT, 1)
    model.write(regs.CTRL, 0x100 | int(enabled))
    return model


@pytest.mark.parametrize("enabled", [False, True])
def test_model_counts_control_frames(enabled):
    model = model_with_port(enabled)
    frames = [
        (pfc_wire(TIMES, 0xA5), False, "pfc"),
        (pfc_wire(TIMES, 0xA5, length=60), False, "runt"),
        (pfc_wire(TIMES, 0xA5), True, "fcs"),
        (pfc_wire(TIMES, 0xA5, length=68), False, "ctrl"),
        (pfc_wire(TIMES, 0xA5, opcode=0x0001), False, "ctrl"),
    ]
    for wire, fcs_error, reason in frames:
        out = model.receive(0, wire, fcs_error)
        assert not out.forwarded and out.reason == reason and out.control is not None
    stats = model.port_stats[0]
    assert stats["PFC_RX_FRAMES"] == 1 and stats["CTRL_DISCARD"] == 2
    assert stats["DROP_RUNT"] == 1 and stats["DROP_FCS"] == 1 and stats["RX_FRAMES"] == 0
    assert [stats[f"PFC_RX_XOFF{prio}"] for prio in range(8)] == [1, 0, 1, 0, 0, 1, 0, 1]
    assert model.charged_total == 0 and stats["ADMIT"] == 0


def test_model_tagged_control_is_data():
    model = model_with_port(True)
    out = model.receive(0, pfc_wire(TIMES, 0xA5, tagged=True))
    assert out.forwarded and out.meta.aprio == 0 and not out.meta.roce
    assert model.port_stats[0]["RX_FRAMES"] == 1 and model.port_stats[0]["PFC_RX_FRAMES"] == 0
    # on a disabled port it is a data frame too, so it is not counted
    model = model_with_port(False)
    assert model.receive(0, pfc_wire(TIMES, 0xA5, tagged=True)).reason == "disabled"
    assert model.port_stats[0]["RX_FRAMES"] == 0


def test_model_mac_address_from_registers():
    model = model_with_port(True)
    model.write(regs.port_reg(0, regs.P_MAC_HI), 0x02A1)
    model.write(regs.port_reg(0, regs.P_MAC_LO), 0xB2C3D4E5)
    assert model.receive(0, pfc_wire(TIMES, 1, dst="02:a1:b2:c3:d4:e5")).reason == "pfc"


def test_model_registers():
    for ports, rate in ((1, 76800), (4, 19200)):
        model = KpModel(ports)
        reset = regs.reset_values(ports)
        for port in range(ports):
            assert reset[regs.port_reg(port, regs.P_PFC_RX_RATE)] == rate
            assert reset[regs.port_reg(port, regs.P_PFC_RX_EN)] == 0
            assert reset[regs.port_reg(port, regs.P_PFC_RX_STUCK)] == 0
        addr = regs.port_reg(ports - 1, regs.P_PFC_RX_RATE)
        model.write(addr, 0)
        assert model.regs[addr] == 1
        model.write(addr, 0xFFFFFFFF)
        assert model.regs[addr] == 0x1FFFF
    model = KpModel(1)
    model.pfc_rx_stuck(0, 3)
    model.pfc_rx_stuck(0, 6)
    stuck = regs.port_reg(0, regs.P_PFC_RX_STUCK)
    assert model.regs[stuck] == 0x48 and model.int_status == 1 << regs.INT_PFC_RX_STUCK
    model.write(stuck, 0x08)
    assert model.regs[stuck] == 0x40
    model.write(regs.INT_STATUS, 1 << 6)
    assert model.int_status == 0
    assert regs.WRITE_MASKS[regs.INT_ENABLE] == 0x7F


def test_counter_addresses():
    assert regs.port_stat(0, "PFC_RX_FRAMES") == 0x2000 + 8 * 18
    assert regs.port_stat(1, "CTRL_DISCARD") == 0x2100 + 8 * 19
    assert regs.pfc_rx_xoff_stat(3, 7) == 0x2300 + 8 * 27
    assert len(regs.PORT_STATS) == 30


def test_pause_bounds_defaults():
    # 0xFFFF quanta: 111,846 cycles in KP1 and 447,385 in KP4
    assert pause_bounds(0, 0xFFFF, 76800)[0] == 111846 == math.floor(Fraction(0xFFFF * 131072, 76800))
    assert pause_bounds(0, 0xFFFF, 19200)[0] == 447385
    high_end, low_from = pause_bounds(100, 1, 76800)
    assert high_end == 101 and low_from == 112
    assert pause_bounds(0, 1, 1)[0] == 131072


def test_timer_single_load():
    timers = PauseTimers(1)
    timers.write_enable(0, 10, 12, 0xFF)
    high_end, low_from = pause_bounds(100, 50, 76800)
    timers.load(0, 100, 0x08, [0, 0, 0, 50, 0, 0, 0, 0])
    assert timers.expect(0, 3, 107) == EITHER
    assert timers.expect(0, 3, 108) == HIGH
    assert timers.expect(0, 3, high_end) == HIGH
    assert timers.expect(0, 3, high_end + 1) == EITHER
    assert timers.expect(0, 3, low_from - 1) == EITHER
    assert timers.expect(0, 3, low_from) == LOW
    assert timers.expect(0, 2, 150) == LOW


def test_timer_enable_history():
    timers = PauseTimers(1)
    timers.load(0, 100, 0x01, [1000] + [0] * 7)
    assert timers.expect(0, 0, 200) == LOW
    entry = timers.write_enable(0, 300, None, 0x01)
    assert timers.expect(0, 0, 299) == LOW
    assert timers.expect(0, 0, 400) == EITHER
    timers.settle_enable(entry, 305)
    assert timers.expect(0, 0, 312) == EITHER
    assert timers.expect(0, 0, 313) == HIGH
    timers.write_enable(0, 500, 503, 0x00)
    assert timers.expect(0, 0, 499) == HIGH
    assert timers.expect(0, 0, 505) == EITHER
    assert timers.expect(0, 0, 511) == LOW


def test_timer_reload_and_stop():
    timers = PauseTimers(1)
    timers.write_enable(0, 0, 0, 0xFF)
    timers.load(0, 100, 0x01, [10] + [0] * 7)
    high_end, _ = pause_bounds(100, 10, 76800)
    # a reload while running keeps the bit high through its own first cycles
    timers.load(0, 110, 0x01, [10] + [0] * 7)
    assert all(timers.expect(0, 0, cycle) == HIGH for cycle in range(108, pause_bounds(110, 10, 76800)[0] + 1))
    # a time of 0 stops it: either until 8 cycles later, then low
    timers.load(0, 120, 0x01, [0] * 8)
    assert timers.expect(0, 0, 119) == HIGH
    assert timers.expect(0, 0, 121) == EITHER
    assert timers.expect(0, 0, 128) == LOW
    # a time of 0 to a stopped timer keeps it low
    timers.load(0, 200, 0x01, [0] * 8)
    assert timers.expect(0, 0, 201) == LOW
    timers.reset(300)
    assert timers.expect(0, 0, 301) == LOW and timers.last_load(0, 0) is None


def test_reload_in_the_last_high_cycle():
    """A reload in the last cycle that the earlier pause must be high keeps the bit high through its own first
    cycles, although the earlier timer may expire in them; one cycle later they are free."""
    timers = PauseTimers(1)
    timers.write_enable(0, 0, 0, 0xFF)
    timers.load(0, 100, 0x01, [10] + [0] * 7)
    high_end, _ = pause_bounds(100, 10, 76800)
    timers.load(0, high_end, 0x01, [10] + [0] * 7)
    assert all(timers.expect(0, 0, cycle) == HIGH for cycle in range(108, pause_bounds(high_end, 10, 76800)[0] + 1))
    timers.load(0, 300, 0x01, [10] + [0] * 7)
    late = pause_bounds(300, 10, 76800)[0] + 1
    timers.load(0, late, 0x01, [10] + [0] * 7)
    assert timers.expect(0, 0, late - 1) == HIGH
    assert all(timers.expect(0, 0, cycle) == EITHER for cycle in range(late, late + 8))
    assert timers.expect(0, 0, late + 8) == HIGH


def test_timer_short_reload():
    """A reload with a time shorter than the settling cycles may end the pause inside them."""
    timers = PauseTimers(1)
    timers.write_enable(0, 0, 0, 0xFF)
    timers.load(0, 100, 0x01, [50] + [0] * 7)
    timers.load(0, 115, 0x01, [1] + [0] * 7)
    assert timers.expect(0, 0, 116) == HIGH
    assert timers.expect(0, 0, 117) == EITHER
    assert timers.expect(0, 0, pause_bounds(115, 1, 76800)[1]) == LOW
    timers.load(0, 130, 0x01, [1] + [0] * 7)
    assert timers.expect(0, 0, 131) == EITHER


def test_timer_boundaries():
    timers = PauseTimers(4)
    timers.load(2, 100, 0x10, [0, 0, 0, 0, 3, 0, 0, 0])
    high_end, low_from = pause_bounds(100, 3, 19200)
    points = []
    cycle = 0
    while (cycle := timers.next_after(2, 4, cycle)) is not None:
        points.append(cycle)
    assert points == sorted({0, 100, 108, high_end + 1, low_from})[1:]


def test_stuck_window():
    assert stuck_window(1000, 4, 10) == (1040, 1068)


def test_stuck_bounds_one_limit():
    limits = LimitSchedule()
    entry = limits.write(10, 4)
    limits.settle(entry, 14)
    assert stuck_bounds(1000, None, limits, 10) == stuck_window(1000, 4, 10)
    # a pause that ends inside the window need not set the bit, and one that ends before it cannot
    assert stuck_bounds(1000, 1050, limits, 10) == (1040, None)
    assert stuck_bounds(1000, 1030, limits, 10) == (None, None)
    # a TICK_DIV of 0 counts as 1
    assert stuck_bounds(1000, None, limits, 0) == stuck_window(1000, 4, 1)
    # a limit of 0 is off
    assert stuck_bounds(1000, None, LimitSchedule(), 10) == (None, None)


def test_stuck_bounds_limit_written_in_pause():
    limits = LimitSchedule()
    entry = limits.write(1400, 2)
    # not yet settled: the bit may be set from the issue cycle, and need not be
    assert stuck_bounds(1000, None, limits, 10) == (1400, None)
    limits.settle(entry, 1404)
    # a limit that the pause has passed sets the bit by the next tick and the settling cycles
    assert stuck_bounds(1000, None, limits, 10) == (1400, 1404 + 10 + 8)
    # a limit not passed yet keeps the window from the rise
    assert stuck_bounds(1390, None, limits, 10) == stuck_window(1390, 2, 10)
    # a larger limit in force before the first one is reached moves the window
    larger = LimitSchedule()
    larger.settle(larger.write(1000, 3), 1003)
    larger.settle(larger.write(1020, 50), 1024)
    assert stuck_bounds(1005, None, larger, 10) == stuck_window(1005, 50, 10)
    # written after the first one is reached, it leaves the bit free to be set from there
    larger = LimitSchedule()
    larger.settle(larger.write(1000, 3), 1003)
    larger.settle(larger.write(1060, 50), 1064)
    assert stuck_bounds(1005, None, larger, 10) == (1035, stuck_window(1005, 50, 10)[1])


def test_pfc_wire_layout():
    wire = pfc_wire(TIMES, 0x1A5)
    assert wire[12:14] == b"\x88\x08" and wire[14:16] == b"\x01\x01"
    assert struct.unpack(">H", wire[16:18])[0] == 0x1A5
    assert struct.unpack(">8H", wire[18:34]) == TIMES


def per_cycle_bounds(accept, time, changes, horizon):
    """High and low cycles of one load by the sum of R taken cycle by cycle, up to horizon.

    changes lists (cycle, rate) in order, each rate in force from its cycle, the first one also before it."""
    rates = [changes[0][1]] * (horizon + 1)
    for start, rate in changes:
        for cycle in range(max(start, 0), horizon + 1):
            rates[cycle] = rate
    prefix = [0] * (horizon + 1)
    for cycle in range(1, horizon + 1):
        prefix[cycle] = prefix[cycle - 1] + rates[cycle]

    def total(first, last):
        return prefix[last] - prefix[first] if last > first else 0

    paused = time * 131072
    ended = (time + 1) * 131072
    high = [c for c in range(accept + 8, horizon + 1) if total(accept, c) <= paused]
    low = [c for c in range(accept, horizon + 1) if total(accept + 1, c - 7) >= ended]
    return high, low


def schedule_of(changes):
    schedule = pfcrx.RateSchedule(changes[0][1], changes[0][0])
    for cycle, rate in changes[1:]:
        schedule.set(cycle, rate)
    return schedule


@pytest.mark.parametrize("rate", [1, 2, 2500, 9000, 19200, 30000, 43691, 65536, 76800, 100000, 131071])
def test_one_rate_gives_one_quantum(rate):
    q = Fraction(131072, rate)
    for accept in (0, 17, 1000):
        for time in (1, 2, 3, 75, 300, 0x8000, 0xFFFF):
            wanted = (math.floor(accept + time * q), math.ceil(accept + (time + 1) * q + 8))
            assert pause_bounds(accept, time, rate) == wanted
            assert pause_bounds(accept, time, pfcrx.RateSchedule(rate, -5)) == wanted
            assert pause_bounds(accept, time, rate, offset=-1) == (wanted[0], wanted[1] - 1)


def test_rate_doubled_by_hand():
    # 9 cycles at 76,800 count 691,200 of the 1,310,720 that 10 quanta take, and 4 more at 153,600 reach
    # 1,305,600; from A + 1, 8 cycles at 76,800 and 6 at 153,600 pass the 1,441,792 of 11 quanta in cycle 1015
    schedule = schedule_of([(0, 76800), (1010, 153600)])
    assert schedule.total(1000, 1013) == 1305600
    assert schedule.total(1001, 1015) == 1536000 and schedule.total(1001, 1014) < 1441792
    assert pause_bounds(1000, 10, schedule) == (1013, 1022)
    assert pause_bounds(1000, 10, 76800) == (1017, 1027)


CHANGES = {
    "doubled": [(0, 76800), (1010, 153600)],
    "quarter": [(0, 76800), (1006, 19200)],
    "fast then back": [(0, 19200), (1020, 76800), (1031, 19200)],
    "slow then fast": [(0, 76800), (1003, 19200), (1012, 131071)],
    "before the load": [(0, 19200), (990, 65536)],
    "in cycle A": [(0, 76800), (1000, 38400)],
    "in cycle A + 1": [(0, 76800), (1001, 38400)],
    "in cycle A + 8": [(0, 76800), (1008, 153600)],
    "inside the last 8 cycles": [(0, 76800), (1014, 19200)],
    "to the minimum": [(0, 76800), (1005, 1)],
    "from the minimum": [(0, 1), (1200, 76800)],
    "three in a row": [(0, 76800), (1004, 19200), (1005, 131071), (1006, 2500)],
}


@pytest.mark.parametrize("name", sorted(CHANGES))
@pytest.mark.parametrize("time", [1, 2, 7, 10])
def test_schedule_against_cycle_sums(name, time):
    changes = CHANGES[name]
    accept = 1000
    schedule = schedule_of(changes)
    high_end, low_from = pause_bounds(accept, time, schedule)
    horizon = low_from + 40
    high, low = per_cycle_bounds(accept, time, changes, horizon)
    assert high == list(range(accept + 8, high_end + 1))
    assert low == list(range(low_from, horizon + 1))
    if len(changes) == 1 or all(cycle <= accept for cycle, _ in changes):
        assert (high_end, low_from) == pause_bounds(accept, time, changes[-1][1])
    assert schedule.total(accept, horizon) == sum(schedule.rate_at(cycle) for cycle in range(accept + 1, horizon + 1))


def test_pending_rate_write_is_loose():
    timers = PauseTimers(4)
    timers.write_enable(3, 0, 0, 0xFF)
    timers.load(3, 1000, 0x01, [10] + [0] * 7)
    entry = timers.write_rate(3, 1005, None, 38400)
    slow = pause_bounds(1000, 10, 19200)
    fast = pause_bounds(1000, 10, schedule_of([(0, 19200), (1005, 38400)]))
    assert fast[0] < slow[0] and fast[1] < slow[1]
    assert timers.expect(3, 0, fast[0]) == HIGH
    assert timers.expect(3, 0, fast[0] + 1) == EITHER
    assert timers.expect(3, 0, slow[1] - 1) == EITHER
    assert timers.expect(3, 0, slow[1]) == LOW
    # 9 cycles at 19,200 and 29 at 38,400 stay within 10 quanta; from A + 1, 8 at 19,200 and 34 at 38,400
    # reach 11 quanta in cycle 1043
    timers.settle_rate(entry, 1010)
    assert timers.rates[3].pending == [] and timers.rate[3] == 38400
    assert timers.last_load(3, 0).bounds() == (1038, 1050)
    assert timers.expect(3, 0, 1038) == HIGH and timers.expect(3, 0, 1039) == EITHER
    assert timers.expect(3, 0, 1049) == EITHER and timers.expect(3, 0, 1050) == LOW
    # the field holds 17 bits
    timers.set_rate(3, 153600, 2000)
    assert timers.rate[3] == 153600 & 0x1FFFF


def test_rate_write_moves_running_timers_only():
    timers = PauseTimers(4)
    timers.write_enable(1, 0, 0, 0xFF)
    timers.write_enable(2, 0, 0, 0xFF)
    timers.load(1, 500, 0x04, [0, 0, 40, 0, 0, 0, 0, 0])
    timers.load(2, 500, 0x04, [0, 0, 40, 0, 0, 0, 0, 0])
    timers.set_rate(1, 0, 600)
    assert timers.rate[1] == 1 and timers.rates[1].rate_at(600) == 1
    high_end, low_from = timers.last_load(1, 2).bounds()
    assert high_end == 500 + math.floor((40 * 131072 - 99 * 19200) / 1) + 99
    assert timers.last_load(2, 2).bounds() == pause_bounds(500, 40, 19200)
    assert timers.expect(1, 2, high_end) == HIGH and timers.expect(1, 2, 1000) == HIGH
    assert timers.expect(2, 2, 1000) == LOW
    assert high_end + 1 in timers.boundaries and low_from in timers.boundaries
    # a reset puts the reset value back
    timers.reset(5000)
    assert timers.rate[1] == 19200 and timers.rates[1].rate_at(6000) == 19200


def test_rate_without_cycle_after_the_pause():
    timers = PauseTimers(1)
    timers.write_enable(0, 0, 0, 0xFF)
    timers.load(0, 100, 0x02, [0, 20, 0, 0, 0, 0, 0, 0])
    before = timers.last_load(0, 1).bounds()
    timers.set_rate(0, 38400)
    assert timers.last_load(0, 1).bounds() == before
    timers.load(0, 400, 0x02, [0, 20, 0, 0, 0, 0, 0, 0])
    assert timers.last_load(0, 1).bounds() == pause_bounds(400, 20, 38400)


def test_bounds_one_edge_earlier():
    for rate in (65536, 76800, 19200):
        high_end, low_from = pause_bounds(40, 6, rate)
        assert pause_bounds(40, 6, rate, offset=-1) == (high_end, low_from - 1)
