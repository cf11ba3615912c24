import random
import struct

import cocotb
from cocotb.triggers import ClockCycles

from kp4env import PortsEnv
from kpenv import packets, regs, watchdog
from kprx import ACTED, CONSUMED, FCS, PRIOS, RUNT, SETTLE, PfcRx, control_frame, mac_string, pause_frame, pfc_frame
from xwatch import OutputWatch

QPNS = (0x000E01, 0x000E02, 0x010E03, 0x000E04)
FILLER_PRIO = 7
LOSSLESS_PRIO = 1
MARK_PRIO = 0
IDLE_CYCLES = 4000

# pause reception: roles of the priorities, rotated by port
PORT_MAC = 0x0200000000B0
REFRESHED = 2
RELEASED = 5
OWN_ADDRESS = 6
NOT_ENABLED = 3
NOT_SELECTED = 4
NEVER_PAUSED = 0
LONG_TIME = 300
MID_TIME = 200
SHORT_TIME = 120
OWN_TIME = 60
UNKNOWN_OPCODE = 0x0102
RUNT_BYTES = 60
# data frames of the port ahead of each control frame
CONTROL_AFTER = (1, 2, 3, 4, 5, 7, 9, 13)

# READ response carve
CARVE = 0x058
CARVE_USED = 0x05C
SHARED_USED = 0x07C
CARVE_ADMIT = 28
CARVE_MISS = 29
CARVE_CELLS = {1: {0: 30}, 4: {1: 30, 3: 20}}
LOSSY_PRIO = 2
READ_FIRST = 0x0D
READ_MIDDLE = 0x0E
READ_LAST = 0x0F
READ_ONLY = 0x10
READ_OPCODES = (READ_FIRST, READ_MIDDLE, READ_LAST, READ_ONLY)
# opcode, priority and frame length of each response, in the order sent; with the carve of 30 cells the fourth
# fits exactly after the third misses, with 20 cells the second and fourth miss
READ_RESPONSES = ((READ_ONLY, LOSSY_PRIO, 700), (READ_FIRST, LOSSLESS_PRIO, 1000), (READ_MIDDLE, LOSSY_PRIO, 500),
                  (READ_LAST, LOSSLESS_PRIO, 150))
AETH = b"\x00\x00\x00\x01"


def tagged(prio):
    return ((packets.TPID_CTAG, prio, 10),)


def port_frames(rng, port, qpn):
    """Mixed frames of one port while the host is stalled: one ICRC failure, ECT frames and a lossless burst."""
    frames = []
    psn = 100 * port
    for length in (60, 333, 1500):
        frames.append(("raw", packets.raw_l2(length, seed=port + length)))
    for length in (rng.randint(60, 200), rng.randint(500, 1400), 2500):
        psn += 1
        frames.append(("roce", packets.roce_sized(qpn, length, psn=psn, ipv=rng.choice([4, 6]))))
    psn += 1
    frames.append(("bad_icrc", packets.roce_sized(qpn, rng.randint(100, 900), psn=psn, bad_icrc=True)))
    for _ in range(4):
        psn += 1
        frames.append(("ect", packets.roce_sized(qpn, rng.randint(200, 700), psn=psn, ecn=2, tags=tagged(MARK_PRIO))))
    for _ in range(4):
        psn += 1
        frames.append(("lossless", packets.roce_sized(qpn, 700, psn=psn, tags=tagged(LOSSLESS_PRIO))))
    rng.shuffle(frames)
    return frames


def read_response(qpn, opcode, prio, length, psn):
    """A READ response of exactly length bytes without FCS, with an AETH where the opcode carries one."""
    head = AETH if opcode != READ_MIDDLE else b""
    header = packets.roce(qpn, psn=psn, opcode=opcode, payload=head, tags=tagged(prio))
    payload = head + bytes((psn + i) & 0xFF for i in range(max(length - len(header), 0)))
    return packets.roce(qpn, psn=psn, opcode=opcode, payload=payload, tags=tagged(prio))


def read_frames(port, qpn):
    """PSN and frame of each READ response of a port."""
    psns = [5000 + 100 * port + index for index in range(len(READ_RESPONSES))]
    return [(psn, read_response(qpn, opcode, prio, length, psn))
            for psn, (opcode, prio, length) in zip(psns, READ_RESPONSES)]


def charge(frame):
    """Cells charged to a single-tagged IP frame without FCS."""
    return -(-(max(len(frame), 64) + 4) // 64)


def expected_carve(carve, reads):
    """Charge, carved flag and miss flag of each READ response of a port by PSN, with the host stalled so that no
    carved cell leaves the carve before the last response is decided."""
    used = 0
    verdicts = {}
    for psn, frame in reads:
        cells = charge(frame)
        carved = used + cells <= carve
        if carved:
            used += cells
        verdicts[psn] = (cells, carved, not carved and carve != 0)
    return verdicts, used


def port_address(port):
    return PORT_MAC + port


def pause_roles(port):
    roles = {"refreshed": REFRESHED, "released": RELEASED, "own": OWN_ADDRESS, "not_enabled": NOT_ENABLED,
             "not_selected": NOT_SELECTED, "never_paused": NEVER_PAUSED}
    return {name: (prio + 3 * port) % PRIOS for name, prio in roles.items()}


def rx_enables(roles):
    return sum(1 << roles[name] for name in ("refreshed", "released", "own", "never_paused"))


def control_frames(port, roles):
    """The partner's control frames of one port in order, each with the class it must take and its FCS flag.

    The frames that must not act carry times that would show on tx_pause if they did."""
    refreshed, released, own = roles["refreshed"], roles["released"], roles["own"]
    first = {refreshed: LONG_TIME, released: MID_TIME, roles["not_enabled"]: SHORT_TIME,
             roles["not_selected"]: 500}
    selected = (1 << refreshed) | (1 << released) | (1 << roles["not_enabled"])
    times = [0 if prio == refreshed else 400 for prio in range(PRIOS)]
    return [
        ("pfc_first", ACTED, pfc_frame(first, enables=selected), False),
        ("pause", CONSUMED, pause_frame(0xFFFF), False),
        ("pfc_other_address", CONSUMED, pfc_frame(times, dst=mac_string(port_address(port + 1))), False),
        ("pfc_runt", RUNT, pfc_frame(times, length=RUNT_BYTES), False),
        ("pfc_refresh", ACTED, pfc_frame({refreshed: LONG_TIME, released: 0}), False),
        ("pfc_fcs_error", FCS, pfc_frame(times, bad_fcs=True), True),
        ("unknown_opcode", CONSUMED, control_frame(UNKNOWN_OPCODE, struct.pack(">H8H", 0xFF, *times)), False),
        ("pfc_own_address", ACTED, pfc_frame({own: OWN_TIME}, dst=mac_string(port_address(port))), False),
    ]


def with_controls(data_frames, controls):
    frames = []
    pending = list(zip(CONTROL_AFTER, controls))
    for index, frame in enumerate(data_frames):
        frames.append(frame)
        while pending and pending[0][0] == index + 1:
            frames.append(pending.pop(0)[1])
    return frames + [control for _, control in pending]


def expected_rx_counts(controls):
    """PFC_RX_FRAMES, CTRL_DISCARD, DROP_RUNT, DROP_FCS and PFC_RX_XOFF per priority of the frames of one port, by
    their fields; the port's data frames have neither a runt nor an FCS error."""
    counts = {"PFC_RX_FRAMES": 0, "CTRL_DISCARD": 0, "DROP_RUNT": 0, "DROP_FCS": 0}
    counts.update({f"PFC_RX_XOFF{prio}": 0 for prio in range(PRIOS)})
    for _, kind, wire, fcs_error in controls:
        if len(wire) < 64:
            counts["DROP_RUNT"] += 1
            continue
        if fcs_error:
            counts["DROP_FCS"] += 1
            continue
        if kind != ACTED:
            counts["CTRL_DISCARD"] += 1
            continue
        counts["PFC_RX_FRAMES"] += 1
        enables = int.from_bytes(wire[16:18], "big")
        for prio in range(PRIOS):
            if enables >> prio & 1 and int.from_bytes(wire[18 + 2 * prio:20 + 2 * prio], "big"):
                counts[f"PFC_RX_XOFF{prio}"] += 1
    return counts


def check_pause_cases(env, port, roles, accepts):
    """The refresh came while both timers of the first frame had to run, and every enabled pause showed."""
    rx = env.rx
    first, refresh = accepts.get("pfc_first"), accepts.get("pfc_refresh")
    if first is None or refresh is None or "pfc_own_address" not in accepts:
        env.error(f"port {port}: acted-on frames {sorted(accepts)} reached the pause timers")
        return
    for name, time in (("refreshed", LONG_TIME), ("released", MID_TIME)):
        high_end = rx.bounds(port, first, time)[0]
        if not first + SETTLE <= refresh <= high_end:
            env.error(f"port {port}: the refresh in cycle {refresh} is outside the {name} pause, cycles "
                      f"{first + SETTLE} to {high_end}")
    nic = env.nic
    for name in ("refreshed", "released", "own"):
        if not nic.rises[port][roles[name]]:
            env.error(f"port {port}: tx_pause priority {roles[name]} ({name}) never rose")
    for name in ("not_enabled", "not_selected", "never_paused"):
        if nic.rises[port][roles[name]]:
            env.error(f"port {port}: tx_pause priority {roles[name]} ({name}) rose")
    falls = nic.falls[port][roles["released"]]
    if not falls or falls[0] > refresh + SETTLE:
        env.error(f"port {port}: the released priority fell in cycles {falls}, by cycle {refresh + SETTLE} "
                  f"expected")


async def check_carve(env, verdicts):
    """Charged cells of the delivered READ responses, the carve counters and the carve's usage after the drain."""
    ports = env.num_ports
    seen = set()
    for meta, _ in env.delivered:
        if not meta.roce or meta.opcode not in READ_OPCODES:
            continue
        key = (meta.port, meta.psn)
        if key not in verdicts:
            env.error(f"READ response port {meta.port} PSN {meta.psn} was not sent")
            continue
        seen.add(key)
        cells, carved, _ = verdicts[key]
        want = 0 if carved else cells
        if meta.cells != want:
            env.error(f"READ response port {meta.port} PSN {meta.psn}: charged cells {meta.cells}, {want} expected "
                      f"({'carved' if carved else 'not carved'})")
    for key in sorted(set(verdicts) - seen):
        env.error(f"READ response port {key[0]} PSN {key[1]} never reached the host")
    if "CARVE_ADMIT" not in env.model.port_stats[0]:
        env.error("the model has no carve counters, so the carve is checked against the test's own count only")
    for port in range(ports):
        admits = sum(1 for (owner, _), verdict in verdicts.items() if owner == port and verdict[1])
        misses = sum(1 for (owner, _), verdict in verdicts.items() if owner == port and verdict[2])
        read_admits = await env.read64(regs.PSTAT_BASE + regs.PSTAT_STRIDE * port + 8 * CARVE_ADMIT)
        read_misses = await env.read64(regs.PSTAT_BASE + regs.PSTAT_STRIDE * port + 8 * CARVE_MISS)
        env.log.info("port %d: CARVE_ADMIT %d, CARVE_MISS %d, %d and %d expected", port, read_admits, read_misses,
                     admits, misses)
        if (read_admits, read_misses) != (admits, misses):
            env.error(f"port {port}: CARVE_ADMIT {read_admits} and CARVE_MISS {read_misses}, {admits} and {misses} "
                      f"expected")
        stats = env.model.port_stats[port]
        if "CARVE_ADMIT" in stats and (stats["CARVE_ADMIT"], stats["CARVE_MISS"]) != (admits, misses):
            env.error(f"port {port}: the model counts {stats['CARVE_ADMIT']} carve admissions and "
                      f"{stats['CARVE_MISS']} misses, {admits} and {misses} expected")
        used = await env.read(regs.port_reg(port, CARVE_USED))
        if used:
            env.error(f"port {port}: CARVE_USED reads {used} after the drain")
    shared = await env.read(SHARED_USED)
    if shared:
        env.error(f"SHARED_USED reads {shared} after the drain")


@cocotb.test()
async def x_start_idle(dut):
    """From an unknown start, every control output is known in each cycle after reset, through QP init and idle."""
    env = PortsEnv(dut, seed=611)
    watch = OutputWatch(env)

    async def body():
        cocotb.start_soon(watch.run())
        await env.reset()
        await env.wait_init()
        await ClockCycles(dut.clk, IDLE_CYCLES)
        watch.report()
        env.check()

    await watchdog(body(), 200000)


@cocotb.test()
async def mixed_traffic(dut):
    """RoCEv2 and non-IP frames of mixed lengths on every port, an ICRC failure, XOFF of a lossless priority, CE
    marks and the partner's control frames, a runt and one with an FCS error among them, with tx_pause checked in
    every cycle, and READ responses carved or missing the carve on the ports with CARVE set."""
    env = PortsEnv(dut, seed=612)
    env.rx = PfcRx(env)
    env.nic = env.rx.nic
    env.keep_delivered = True
    rng = random.Random(612)
    ports = env.num_ports

    async def body():
        carves = CARVE_CELLS[ports]
        port_regs = {regs.P_CFG: (1 << (8 + LOSSLESS_PRIO)) | (FILLER_PRIO << 1), regs.P_HEADROOM: 200,
                     CARVE: lambda port: carves.get(port, 0),
                     regs.P_MAC_LO: lambda port: port_address(port) & 0xFFFFFFFF,
                     regs.P_MAC_HI: lambda port: port_address(port) >> 32}
        global_regs = {regs.STRICT_MASK: 1 << FILLER_PRIO}
        queue_regs = {}
        for port in range(ports):
            queue_regs[(port, FILLER_PRIO, regs.Q_FLOOR)] = 400
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XOFF)] = 20
            queue_regs[(port, LOSSLESS_PRIO, regs.Q_XON)] = 5
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_MIN)] = 0
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_MAX)] = 8
            queue_regs[(port, MARK_PRIO, regs.Q_ECN_SLOPE)] = 0x7FFF
        env.lossless = True
        await env.bring_up(qpns=QPNS[:ports], port_regs=port_regs, global_regs=global_regs,
                           queue_regs=queue_regs, floor=0)
        roles = [pause_roles(port) for port in range(ports)]

        # telemetry trailers on the even ports only
        stamped_ports = [port for port in range(ports) if port % 2 == 0]
        for port in stamped_ports:
            await env.telem_enable(port, 1)
        for port in range(ports):
            await env.rx.write_enable(port, rx_enables(roles[port]))

        # a strict-priority filler holds the host output stage, so the other queues fill
        env.host.pause = True
        env.credit_hold = True
        env.queue_frame(packets.udp_sized(9000, seed=5), 0)
        await env.wait_idle()
        await ClockCycles(dut.clk, 100)
        records = []
        controls = []
        carve_verdicts = {}
        carved_cells = []
        for port in range(ports):
            controls.append(control_frames(port, roles[port]))
            data_frames = port_frames(rng, port, QPNS[port])
            reads = read_frames(port, QPNS[port])
            # after the last control frame, so the pause timing cases keep their spacing
            for offset, (_, frame) in enumerate(reads):
                data_frames.insert(CONTROL_AFTER[-1] + 2 * offset, ("read", frame))
            verdicts, used = expected_carve(carves.get(port, 0), reads)
            carve_verdicts.update({(port, psn): verdict for psn, verdict in verdicts.items()})
            carved_cells.append(used)
            for item in with_controls(data_frames, controls[port]):
                if len(item) == 4:
                    name, control, wire, fcs_error = item
                    record = env.queue_wire(wire, port, fcs_error=fcs_error, label=f"{name} port {port}")
                    records.append((name, port, record, control))
                else:
                    kind, frame = item
                    records.append((kind, port, env.queue_frame(frame, port, label=f"{kind} port {port}"), None))
        await env.wait_idle()
        await ClockCycles(dut.clk, 200)
        for port in range(ports):
            await env.rx.check_pause_register(port)
            held = await env.read(regs.port_reg(port, CARVE_USED))
            if held != carved_cells[port]:
                env.error(f"port {port}: CARVE_USED reads {held} with the host stalled, {carved_cells[port]} carved")

        for port in range(ports):
            if not env.model.queues[8 * port + LOSSLESS_PRIO].xoff:
                env.error(f"port {port}: the model does not reach XOFF on the lossless priority")
            stats = env.model.port_stats[port]
            if not stats["ECN_MARK"]:
                env.error(f"port {port}: the model marks no frame")
            if stats["DROP_ICRC"] != 1:
                env.error(f"port {port}: the model drops {stats['DROP_ICRC']} frames for ICRC, 1 sent")
        for kind, port, record, control in records:
            if record.outcome is None:
                env.error(f"{kind} frame of port {port} never reached the model")
            elif control is not None:
                seen = getattr(record.outcome.control, "kind", None)
                if seen != control or record.outcome.forwarded:
                    env.error(f"{kind} frame of port {port} takes class {seen} in the model, {control} expected")
            elif kind != "bad_icrc" and not record.outcome.forwarded:
                env.error(f"{kind} frame of port {port} is dropped by the model ({record.outcome})")

        # release the host; XON follows the drain
        env.host.pause = False
        env.credit_hold = False
        await env.drain()
        await ClockCycles(dut.clk, 500)
        for port in range(ports):
            frames = env.port_pfc[port]
            kinds = ["xoff" if frame["enables"] & (1 << LOSSLESS_PRIO) and frame["times"][LOSSLESS_PRIO]
                     else "xon" for _, frame in frames]
            env.log.info("port %d: PFC frames %s", port, kinds)
            if not kinds or kinds[0] != "xoff" or kinds[-1] != "xon":
                env.error(f"port {port}: PFC frames {kinds}, XOFF first and XON last expected")
            env.model.port_stats[port]["PFC_XOFF_FRAMES"] += kinds.count("xoff")
            env.model.port_stats[port]["PFC_XON_FRAMES"] += kinds.count("xon")
        env.log.info("model: %s marks, %d CNP requests, %d packets delivered",
                     [env.model.port_stats[port]["ECN_MARK"] for port in range(ports)],
                     len(env.model.cnp_requests), env.received)

        # pause reception after the traffic
        await env.rx.wait_idle(limit=20000)
        for port in range(ports):
            seen = await env.rx.check_pause_register(port)
            if seen:
                env.error(f"PFC_RX_PAUSE of port {port} reads 0x{seen:02x} after every pause ended")
            accepts = {kind: record.accept_cycle for kind, index, record, control in records
                       if index == port and control == ACTED and hasattr(record, "accept_cycle")}
            check_pause_cases(env, port, roles[port], accepts)
            stats = env.model.port_stats[port]
            for name, count in expected_rx_counts(controls[port]).items():
                if stats[name] != count:
                    env.error(f"port {port}: the model counts {stats[name]} in {name}, the frames sent give {count}")
            env.log.info("port %d: tx_pause rises %s", port,
                         {prio: len(env.nic.rises[port][prio]) for prio in range(PRIOS) if env.nic.rises[port][prio]})
        stamps = [sum(1 for stamp in env.stamps if stamp.meta.port == port) for port in range(ports)]
        env.log.info("stamped packets by port: %s", stamps)
        for port in range(ports):
            if (port in stamped_ports) != (stamps[port] > 0):
                env.error(f"port {port}: {stamps[port]} stamped packets with TELEM.EN "
                          f"{int(port in stamped_ports)}")
        await check_carve(env, carve_verdicts)
        control_packets = [data for _, data in env.delivered if data[12:14] == b"\x88\x08"]
        if control_packets:
            env.error(f"{len(control_packets)} host packets carry EtherType 0x8808")
        await env.finish_ports(qpns=QPNS[:ports], expect_pfc=True)

    await watchdog(body(), 2000000)
