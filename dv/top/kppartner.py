import random
from collections import deque

from cocotb.triggers import ClockCycles, RisingEdge
from scapy.contrib.mac_control import MACControlClassBasedFlowControl
from scapy.layers.l2 import Ether

from kpenv import DrivenEnv, packets, regs, watchdog
from kpmac import wire_record
from kpmodel.lossless import (HOST_STAGE_CELLS, PFC_WIRE_BYTES, QUANTUM_BITS, StagedModel, delay_bytes,
                              headroom_allowance, largest_response)

PFC_DST = "01:80:c2:00:00:01"
PFC_OPCODE = 0x0101
MAC_CONTROL_TYPE = 0x8808
XOFF_LIMIT = 20
MAX_FRAME_WIRE = 9216 + 20

# a state change this recent may not be in a frame yet: the request bound plus the grant cycle
SETTLE = XOFF_LIMIT + 4

# 100 Gb/s and 25 Gb/s in wire bytes per 3 ns cycle
BUILDS = {
    1: {"mac_w": 512, "wire_rate": 37.5, "pfc_beats": 1, "last_keep": 60},
    4: {"mac_w": 128, "wire_rate": 9.375, "pfc_beats": 4, "last_keep": 12},
}


def parse_pfc(data):
    """PFC frame fields as scapy decodes them."""
    frame = Ether(data)
    pfc = frame.getlayer(MACControlClassBasedFlowControl)
    if pfc is None:
        return {"dst": frame.dst, "src": frame.src, "type": frame.type, "opcode": None, "enables": None,
                "times": None, "tail": b""}
    enables = (pfc._reserved << 8) | sum(getattr(pfc, f"c{prio}_enabled") << prio for prio in range(8))
    times = tuple(getattr(pfc, f"c{prio}_pause_time") for prio in range(8))
    return {"dst": frame.dst, "src": frame.src, "type": frame.type, "opcode": pfc._op_code,
            "enables": enables, "times": times, "tail": bytes(pfc.payload)}


def mac_string(value):
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


class Partner:
    """Link partner of one port: pause timers per priority in bit times, applied after the response delay."""

    def __init__(self, env, port, rng, response, cable):
        self.env = env
        self.port = port
        self.rng = rng
        self.response = response
        self.cable = cable
        self.bits_per_cycle = int(env.wire_rate * 8)
        self.pfc_wire_cycles = -(-PFC_WIRE_BYTES // env.wire_rate)
        self.timers = [0] * 8
        self.arrivals = deque()
        self.queues = {prio: deque() for prio in range(8)}
        self.paused_cycles = [0] * 8
        self.lapses = 0

    def apply_delay(self):
        return int(self.pfc_wire_cycles) + 2 * self.cable + self.response

    def pending(self):
        return any(self.queues.values())

    def add(self, prio, frame, label=None, not_before=None, in_flight=False):
        """Queues a frame; one in flight was started before any pause of its priority took effect."""
        self.queues[prio].append((frame, label, not_before, in_flight))

    def receive(self, cycle, enables, times):
        self.arrivals.append((cycle + self.apply_delay(), enables, times))

    def tick(self, cycle):
        for prio in range(8):
            if self.timers[prio] > 0:
                self.paused_cycles[prio] += 1
                self.timers[prio] -= self.bits_per_cycle
                if self.timers[prio] <= 0:
                    self.timers[prio] = 0
                    self._lapse(prio, cycle, "expiry")
        while self.arrivals and self.arrivals[0][0] <= cycle:
            _, enables, times = self.arrivals.popleft()
            for prio in range(8):
                if not (enables >> prio) & 1:
                    continue
                if times[prio]:
                    self.timers[prio] = times[prio] * QUANTUM_BITS
                elif self.timers[prio]:
                    self.timers[prio] = 0
                    self._lapse(prio, cycle, "XON")

    def _lapse(self, prio, cycle, cause):
        self.lapses += 1
        self.env.partner_lapse(self.port, prio, cycle, cause)

    def paused(self, prio):
        return self.timers[prio] > 0

    def source(self, port, cycle):
        ready = [prio for prio, queue in self.queues.items() if queue and (queue[0][3] or not self.timers[prio]) and
                 (queue[0][2] is None or cycle >= queue[0][2])]
        if not ready:
            return None
        prio = self.rng.choice(ready)
        frame, label, *_ = self.queues[prio].popleft()
        return wire_record(packets.with_fcs(frame), port, label=label)


class PfcMac:
    """MAC side of one port's PFC request and frame stream."""

    def __init__(self, port):
        self.port = port
        self.state = "idle"
        self.rise = None
        self.wait = 0
        self.grant_cycle = None
        self.beats = []


class Crossing:
    def __init__(self, port, prio, record, bound):
        self.port = port
        self.prio = prio
        self.record = record
        self.bound = bound
        self.latency = None


class PartnerEnv(DrivenEnv):
    """Lossless traffic through a pausing link partner on every port, with the checks of every cycle."""

    def __init__(self, dut, seed, num_ports, lossless, response, cable, pause_quanta, refresh, port_macs=None,
                 grant_delay=None):
        build = BUILDS[num_ports]
        self.wire_rate = build["wire_rate"]
        self.build = build
        super().__init__(dut, seed=seed, num_ports=num_ports, mac_w=build["mac_w"],
                         wire_bytes_per_cycle=build["wire_rate"])
        dut.pfc_tready.value = (1 << num_ports) - 1
        self.model = StagedModel(num_ports)
        self.model.transition_listener = self._transition
        self.lossless = tuple(lossless)
        self.pause_quanta = pause_quanta
        self.refresh = refresh
        self.port_macs = port_macs or [0x02AABBCCDD00 + port for port in range(num_ports)]
        self.partners = [Partner(self, port, random.Random(seed * 7 + port), response, cable)
                         for port in range(num_ports)]
        for port, partner in enumerate(self.partners):
            self.driver.set_source(port, partner.source)
        self.driver.beat_listeners.append(self._beat)
        # the local MAC may be sending a maximum frame when the request comes, which the headroom rule covers
        self.grant_delay_max = int(MAX_FRAME_WIRE / self.wire_rate)
        self.grant_delay = grant_delay or self._grant_delay
        self.pfc_macs = [PfcMac(port) for port in range(num_ports)]
        self.pfc_log = [[] for _ in range(num_ports)]
        self.current_record = None
        self.crossings = []
        self.open_crossings = []
        self.exits_at_low_exit = {}
        self.latencies = {"low": [], "high": []}
        self.last_xoff_grant = [None] * num_ports
        self.port_out = [True] * num_ports
        # the round robin of the merge serves a port with a cell at least once in this many cycles
        self.merge_interval = num_ports
        self.cell_leave = [0] * num_ports
        self.xoff_cycles = {"low": 0, "certain": 0}
        self.port_entry = [0] * num_ports
        self.refresh_gaps = [[] for _ in range(num_ports)]
        self.reported = set()
        self.irq_allowed = False
        self.checks_on = True
        self.host_packet = None
        self.counts = {(port, prio): [0, 0] for port in range(num_ports) for prio in range(8)}
        self.pfc_state = {(port, prio): False for port in range(num_ports) for prio in range(8)}
        self.watchdog_cycles = 0
        self.cycles_per_us = 333
        self.storms = []
        self.queue_records = {qid: deque() for qid in range(8 * num_ports)}
        self.last_xon = {}
        self.toggles = []
        self.peak_carve = [0] * num_ports

    def _grant_delay(self, port):
        if self.rng.random() < 0.9:
            return self.rng.randint(0, 40)
        return self.rng.randint(40, self.grant_delay_max)

    # background tasks of the base class, thinned out because every task wakes each cycle
    async def _protocol_monitor(self):
        return

    async def _cnp_sink(self):
        dut = self.dut
        dut.cnp_tready.value = 1
        while True:
            await RisingEdge(dut.cnp_tvalid)
            while int(dut.cnp_tvalid.value):
                await RisingEdge(dut.clk)
                if int(dut.cnp_tvalid.value):
                    value = int(dut.cnp_tdata.value)
                    self.cnp_seen.append((value & 0xFFFFFF, (value >> 24) & 3))

    async def _credit_driver(self):
        dut = self.dut
        while True:
            if not self.credit_queue or self.credit_hold or self.in_reset:
                await ClockCycles(dut.clk, 16)
                continue
            qpn, gen, cells = self.credit_queue.popleft()
            dut.cr_tdata.value = (cells << 32) | (gen << 24) | qpn
            dut.cr_tvalid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if self.in_reset:
                    break
                if int(dut.cr_tready.value):
                    self.model.credit_return(qpn, gen, cells)
                    self.credits_returned += 1
                    break
            dut.cr_tvalid.value = 0

    # sizing by the rule
    @staticmethod
    def headroom(lossless_count, max_frame, response, cable, wire_rate):
        return lossless_count * headroom_allowance(max_frame, delay_bytes(response, cable, wire_rate))

    @staticmethod
    def largest_response(budget_cells, lossless_count, max_frame, cable, wire_rate):
        return largest_response(budget_cells, lossless_count, max_frame, cable, wire_rate)

    # model hooks
    def _model_receive(self, record):
        self.current_record = record
        self.model.cycle = self.cycle
        self.model.last_charge = None
        before = [dict(stats) for stats in self.model.drop_stats]
        super()._model_receive(record)
        self.peak_carve[record.port] = max(self.peak_carve[record.port], self.model.carve_high[record.port])

        # the model charges at the first beat, the block once the header cells have left the cell queue
        record.charge = self.model.last_charge
        record.header_leave = None
        if record.charge is not None:
            records = self.queue_records[record.charge.qid]
            records.append(record)
            while records[0].charge.deadline is not None and \
                    records[0].charge.deadline < self.cycle - 4 * self.refresh_limit():
                records.popleft()
        for qid, stats in enumerate(self.model.drop_stats):
            port, prio = divmod(qid, 8)
            for reason in ("POOL", "CAP"):
                if stats[reason] != before[qid][reason] and self.model.lossless(port, prio):
                    self.error(f"the model drops a lossless frame of port {port} priority {prio} for {reason} "
                               f"at cycle {self.cycle}")

    def _beat(self, port, record, beat):
        self._cell_queue(port, record, beat)
        if beat == self.driver.beats(record) - 1 and record.outcome is not None and record.outcome.forwarded:
            self.model.cycle = self.cycle
            meta = record.outcome.meta
            self.model.frame_readable(port, meta.aprio, meta.qprio, record.outcome.cells_used, meta.carved)

    def _cell_queue(self, port, record, beat):
        """Latest cycle at which each cell can leave its port's cell queue, at the merge's slowest service.

        A frame's admission window opens at its header beat and closes XOFF_LIMIT cycles after the latest
        cycle at which its second cell can leave the queue.
        """
        cell_beats = max(64 // self.driver.beat_bytes, 1)
        beats = self.driver.beats(record)
        if (beat + 1) % cell_beats and beat != beats - 1:
            return
        self.cell_leave[port] = max(self.cycle, self.cell_leave[port]) + self.merge_interval
        if beat != self.header_beat(record):
            return
        record.header_leave = self.cell_leave[port]
        if getattr(record, "charge", None) is not None:
            self.model.admission_window(record.charge, self.cycle, record.header_leave + XOFF_LIMIT)

    def _transition(self, qid, bound, state):
        port, prio = divmod(qid, 8)
        high = self.model.high[qid]
        if not state:
            if bound == "low":
                self.exits_at_low_exit[qid] = high.exits
            return
        record = self.current_record
        if record is None or record.port != port or record.end_cycle is not None:
            return

        # the block was out of XOFF when the high bound last was, so it crossed after that
        if bound == "low":
            if not high.xoff:
                out_cycle = self.cycle
            elif high.exits != self.exits_at_low_exit.get(qid, -1):
                out_cycle = high.exit_cycle
            else:
                return
        else:
            out_cycle = self.cycle
        crossing = Crossing(port, prio, record, bound)
        crossing.out_cycle = out_cycle
        crossing.exact = bound == "low" and not high.xoff
        track = self.model.tracks[(qid, False)]
        crossing.state = (f"low {self.model.queues[qid].occupancy}, high {high.occupancy}, readable {track.readable}, "
                          f"taken {track.taken}, released early {track.early}, head {self.model.head}, out since "
                          f"{out_cycle}, frame from cycle {record.start_cycle}")
        self.crossings.append(crossing)

        # the block may have crossed on an earlier frame, whose XOFF is already out
        for _, grant, _, pfc in self.pfc_log[port]:
            if grant >= out_cycle and pfc["times"] and pfc["times"][prio]:
                crossing.latency = 0
                self.latencies[bound].append(0)
                return
        self.open_crossings.append(crossing)

    def known_xoff(self, port, prio):
        return self.model.known_xoff(port, prio)

    def header_beat(self, record):
        return min(127 // self.driver.beat_bytes, self.driver.beats(record) - 1)

    # the checks of every cycle run in the MAC loop, which replaces the base class's
    async def _pfc_mac(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.cycle
            self.model.cycle = cycle
            self.model.settle_charges(cycle)
            for partner in self.partners:
                partner.tick(cycle)
            if self.in_reset:
                dut.pfc_gnt.value = 0
                continue
            self._host_beat()
            req = int(dut.pfc_req.value)
            valid = int(dut.pfc_tvalid.value)
            ready = int(dut.pfc_tready.value)
            grants = 0
            for mac in self.pfc_macs:
                grants |= self._pfc_port(mac, cycle, req, valid, ready) << mac.port
            dut.pfc_gnt.value = grants
            if self.checks_on:
                self._cycle_checks(cycle)

    def _pfc_port(self, mac, cycle, req, valid, ready):
        bit = 1 << mac.port
        if mac.state == "idle":
            if req & bit:
                mac.rise = cycle
                self.log.info("port %d PFC request at cycle %d: %s", mac.port, cycle, "; ".join(
                    f"priority {prio} low {self.model.queues[8 * mac.port + prio].occupancy}/"
                    f"{self.model.queues[8 * mac.port + prio].hdrm_used} high "
                    f"{self.model.high[8 * mac.port + prio].occupancy}/{self.model.high[8 * mac.port + prio].hdrm_used}"
                    for prio in self.lossless))
                mac.wait = self.grant_delay(mac.port)
                mac.state = "wait"
            else:
                return 0
        if mac.state == "wait":
            if mac.wait > 0:
                mac.wait -= 1
                return 0
            mac.state = "grant"
            return 1
        if mac.state == "grant":
            # the grant was seen at this edge, so the frame is built from the state of this cycle
            mac.grant_cycle = cycle
            mac.snapshot = self._snapshot(mac.port)
            mac.beats = []
            mac.state = "frame"
            return 0
        if mac.state == "frame" and valid & bit and ready & bit:
            width = self.driver.mac_w
            data = (int(self.dut.pfc_tdata.value) >> (mac.port * width)) & ((1 << width) - 1)
            keep_width = width // 8
            keep = (int(self.dut.pfc_tkeep.value) >> (mac.port * keep_width)) & ((1 << keep_width) - 1)
            last = (int(self.dut.pfc_tlast.value) >> mac.port) & 1
            mac.beats.append((data, keep))
            if last:
                self._pfc_frame(mac, cycle)
                mac.state = "idle"
        return 0

    def _snapshot(self, port):
        state = {}
        for prio in range(8):
            state[prio] = (self.known_xoff(port, prio), self.model.known_xon(port, prio),
                           self.cycle - self.model.last_change(port, prio),
                           self.model.high[8 * port + prio].entries, self.model.queues[8 * port + prio].drop_mode)
        return state

    def _pfc_frame(self, mac, cycle):
        port = mac.port
        beat_bytes = self.driver.beat_bytes
        data = b""
        full = (1 << beat_bytes) - 1
        where = f"port {port} PFC frame granted at cycle {mac.grant_cycle}"
        if len(mac.beats) != self.build["pfc_beats"]:
            self.error(f"{where}: {len(mac.beats)} beats, {self.build['pfc_beats']} expected")
        for index, (value, keep) in enumerate(mac.beats):
            is_last = index == len(mac.beats) - 1
            expected_keep = (1 << self.build["last_keep"]) - 1 if is_last else full
            if keep != expected_keep:
                self.error(f"{where}: beat {index} keep 0x{keep:x}, 0x{expected_keep:x} expected")
            if bin(keep + 1).count("1") != 1:
                self.error(f"{where}: keep 0x{keep:x} not contiguous")
            data += value.to_bytes(beat_bytes, "little")[:bin(keep).count("1")]
        pfc = parse_pfc(data)
        self.pfc_log[port].append((cycle, mac.grant_cycle, mac.rise, pfc))
        if pfc["times"] is not None:
            xoff = sum(1 << prio for prio in range(8) if pfc["times"][prio])
            self.log.info("port %d PFC frame: request %d, grant %d, enables 0x%02x, XOFF 0x%02x", port, mac.rise,
                          mac.grant_cycle, pfc["enables"], xoff)
        self._check_pfc_fields(port, pfc, where, len(data))
        if pfc["times"] is None:
            return
        self._check_pfc_state(port, pfc, mac, where)
        self._close_crossings(port, pfc, mac)
        self.partners[port].receive(cycle, pfc["enables"], pfc["times"])

    def _check_pfc_fields(self, port, pfc, where, length):
        if length != 60:
            self.error(f"{where}: {length} bytes, 60 expected")
        if pfc["dst"] != PFC_DST:
            self.error(f"{where}: destination {pfc['dst']}")
        if pfc["src"] != mac_string(self.port_macs[port]):
            self.error(f"{where}: source {pfc['src']}, {mac_string(self.port_macs[port])} expected")
        if pfc["type"] != MAC_CONTROL_TYPE or pfc["opcode"] != PFC_OPCODE:
            self.error(f"{where}: EtherType 0x{pfc['type']:04x}, opcode {pfc['opcode']}")
        if pfc["enables"] is not None and pfc["enables"] >> 8:
            self.error(f"{where}: class-enable vector 0x{pfc['enables']:04x} above priority 7")
        if any(pfc["tail"]):
            self.error(f"{where}: nonzero bytes after the pause times")

    def _check_pfc_state(self, port, pfc, mac, where):
        previous = self.pfc_log[port][-2][3] if len(self.pfc_log[port]) > 1 else None
        previous_grant = self.pfc_log[port][-2][1] if len(self.pfc_log[port]) > 1 else None
        carries_xoff = False
        for prio in range(8):
            enabled = (pfc["enables"] >> prio) & 1
            time = pfc["times"][prio]
            known_xoff, known_xon, since, entries, drop_mode = mac.snapshot[prio]
            label = f"{where}, priority {prio}"
            lossless = prio in self.lossless
            if not lossless:
                if enabled or time:
                    self.error(f"{label}: enable {enabled} time {time} on a lossy priority")
                continue
            if time not in (0, self.pause_quanta) or (time and not enabled):
                self.error(f"{label}: enable {enabled} time {time}")
            if time:
                carries_xoff = True
            settled = since > SETTLE
            if known_xoff and enabled and not time and self._storm(port, prio, mac.grant_cycle):
                known_xoff = False
                known_xon = True
            if known_xoff and settled and not time:
                certain = self.model.certain[8 * port + prio]
                low = self.model.queues[8 * port + prio]
                high = self.model.high[8 * port + prio]
                self.error(f"{label}: the queue is in XOFF by the model's certain bound, the frame has time "
                           f"{time} (certain bound {certain.occupancy} cells with {certain.hdrm_used} in headroom, "
                           f"low bound {low.occupancy} with {low.hdrm_used}, high bound {high.occupancy} with "
                           f"{high.hdrm_used})")
            if known_xon and settled and time:
                self.error(f"{label}: the queue is out of XOFF by the model's high bound, the frame has XOFF")
            was_xoff = previous is not None and previous["times"][prio] != 0
            if was_xoff and known_xon and settled and not enabled:
                self.error(f"{label}: left XOFF since the last frame, the enable bit is clear")
            quiet = previous_grant is not None and entries == getattr(self, "_entries", {}).get((port, prio))
            if previous is not None and not was_xoff and known_xon and settled and quiet and enabled:
                self.error(f"{label}: enable set with no XOFF since the last frame")
            self._count(port, prio, bool(time), bool(enabled and not time))
            if enabled and not time:
                self.last_xon[(port, prio)] = (mac.grant_cycle, previous_grant)
            elif time:
                self._check_toggle(port, prio, mac.grant_cycle, label)
        self._entries = getattr(self, "_entries", {})
        for prio in range(8):
            self._entries[(port, prio)] = mac.snapshot[prio][3]
        if carries_xoff:
            last = self.last_xoff_grant[port]
            if last is not None:
                self.refresh_gaps[port].append(mac.grant_cycle - last)
            self.last_xoff_grant[port] = mac.grant_cycle

    def _check_toggle(self, port, prio, grant, label):
        """An XOFF that follows an XON within a refresh period must come from a charge that enters XOFF anew."""
        xon = self.last_xon.pop((port, prio), None)
        if xon is None or grant - xon[0] > self.refresh:
            return
        xon_grant, before = xon

        # the queue left XOFF after the frame before the XON, so only frames decided since can take it back
        since = (before if before is not None else 0) - SETTLE
        frames = [record for record in self.queue_records[8 * port + prio] if record.charge.earliest is not None
                  and record.charge.earliest <= grant and record.charge.deadline >= since]
        toggle = {"port": port, "prio": prio, "xon": xon_grant, "xoff": grant, "frames": frames}
        self.toggles.append(toggle)
        if not frames:
            self.error(f"{label}: XOFF {grant - xon_grant} cycles after an XON granted at cycle {xon_grant}, with "
                       f"no frame of the queue decided since cycle {since}")
        elif len(frames) == 1 and not self.model.reentry_by_charge(port, prio, frames[0].charge.cells):
            record = frames[0]
            toggle["fault"] = True
            self.error(f"{label}: XON granted at cycle {xon_grant} and XOFF {grant - xon_grant} cycles later from "
                       f"the charge of one frame ({record.charge.cells} cells, first beat at cycle "
                       f"{record.start_cycle}, admission window {record.charge.earliest} to "
                       f"{record.charge.deadline}), which by the model holds the queue in XOFF when decided "
                       f"before the exit and stays below XOFF when decided after it")
        else:
            self.log.info("port %d priority %d: XON granted at cycle %d, XOFF at %d after %d frames of the queue",
                          port, prio, xon_grant, grant, len(frames))

    def _storm(self, port, prio, grant):
        """An XON while the queue holds XOFF is the storm watchdog when the watchdog time has passed."""
        if not self.watchdog_cycles:
            return False
        since = self.model.queues[8 * port + prio].since
        if grant - since < self.watchdog_cycles - self.cycles_per_us:
            return False
        self.model.enter_drop_mode(port, prio)
        self.storms.append((port, prio, since, grant))
        self.log.info("port %d priority %d enters drop mode: XON granted at cycle %d, XOFF since cycle %d", port,
                      prio, grant, since)
        return True

    def _count(self, port, prio, xoff, xon):
        key = (port, prio)
        if xoff and not self.pfc_state[key]:
            self.counts[key][0] += 1
            self.pfc_state[key] = True
        elif xon and self.pfc_state[key]:
            self.counts[key][1] += 1
            self.pfc_state[key] = False

    def _close_crossings(self, port, pfc, mac):
        still_open = []
        for crossing in self.open_crossings:
            record = crossing.record
            beat = self.header_beat(record)
            if crossing.port != port or not pfc["times"][crossing.prio] or mac.grant_cycle < crossing.out_cycle:
                still_open.append(crossing)
                continue

            # a frame granted before the crossing frame's header arrived carries an earlier crossing
            header = record.beat_cycles[beat] if len(record.beat_cycles) > beat else self.cycle
            crossing.latency = max(mac.rise - header, 0)
            self.latencies[crossing.bound].append(crossing.latency)
            queue_wait = record.header_leave - header if record.header_leave is not None else 0
            if crossing.bound == "low" and crossing.latency > XOFF_LIMIT + queue_wait:
                self.error(f"port {port} priority {crossing.prio}: XOFF request {crossing.latency} cycles after "
                           f"the header of the crossing frame, {XOFF_LIMIT} allowed after {queue_wait} cycles "
                           f"in the cell queue ({crossing.state})")
        self.open_crossings = still_open

    # host output: the cells the host takes, and the packet it is shown
    def _host_beat(self):
        dut = self.dut
        valid = int(dut.host_tvalid.value)
        if not valid:
            if self.host_packet is None:
                self.model.set_head(None)
            return
        if self.host_packet is None:
            user = int(dut.host_tuser.value)
            port = user & 3
            aprio = (user >> 90) & 7
            length = (user >> 5) & 0x3FFF
            cells = -(-(length + 4) // 64)
            # A carved packet shows a charge of 0 cells, which no other RoCEv2 packet does. The packet checks
            # hold the field to the model, so a wrong zero there fails the run anyway.
            carved = bool((user >> 19) & 1) and not (user >> 82) & 0xFF
            self.host_packet = [port, aprio, cells, 0, carved]
        port, aprio, cells, taken, carved = self.host_packet
        self.model.set_head((8 * port + aprio, cells - taken, carved))
        if not int(dut.host_tready.value):
            return
        self.host_packet[3] += 1
        count = 1
        if int(dut.host_tlast.value):
            count = cells - taken
            self.host_packet = None
        self.model.cell_taken(port, aprio, count, carved)

    # checks
    def _cycle_checks(self, cycle):
        if not self.irq_allowed and int(self.dut.irq.value):
            self._once("irq", f"irq high at cycle {cycle} with only the lossless drop cause enabled")
        for port, partner in enumerate(self.partners):
            port_xoff = False
            for prio in self.lossless:
                if self.model.queues[8 * port + prio].xoff:
                    self.xoff_cycles["low"] += 1
                if not self.known_xoff(port, prio):
                    continue
                self.xoff_cycles["certain"] += 1
                port_xoff = True
                since = cycle - self.model.xoff_since(port, prio)
                if since > self.pause_settle(port) and not partner.paused(prio):
                    self._once(("unpaused", port, prio, self.model.xoff_since(port, prio)),
                               f"port {port} priority {prio} is in XOFF by the model's certain bound since cycle "
                               f"{cycle - since}, and the partner's pause timer is not running at cycle {cycle}")
            # the refresh period runs from the last XOFF frame, or from the entry of a port that was all out
            if not port_xoff:
                self.port_out[port] = True
                continue
            if self.port_out[port]:
                self.port_out[port] = False
                self.port_entry[port] = cycle
            last = max(self.last_xoff_grant[port] or 0, self.port_entry[port] + XOFF_LIMIT)
            if cycle - last > self.refresh_limit():
                self._once(("refresh", port, last), f"port {port} has a priority in XOFF and no XOFF frame "
                                                    f"granted since cycle {last} (cycle {cycle})")

    def pause_settle(self, port):
        return XOFF_LIMIT + self.max_grant_delay() + 2 * self.build["pfc_beats"] + \
            self.partners[port].apply_delay() + 8

    def refresh_limit(self):
        return self.refresh + self.max_grant_delay() + 2 * self.build["pfc_beats"] + 8

    def max_grant_delay(self):
        return self.grant_delay_max

    def partner_lapse(self, port, prio, cycle, cause):
        if prio not in self.lossless or not self.checks_on:
            return
        certain = self.model.certain[8 * port + prio]
        if self.known_xoff(port, prio) and cycle - certain.since > self.pause_settle(port):
            self.error(f"invariant: port {port} priority {prio} pause lapsed by {cause} at cycle {cycle} while "
                       f"the queue is in XOFF by the model's certain bound (occupancy {certain.occupancy}, "
                       f"headroom {certain.hdrm_used})")

    def _once(self, key, text):
        if key in self.reported:
            return
        self.reported.add(key)
        self.error(text)

    # reports
    def summary(self):
        for port in range(self.num_ports):
            for prio in self.lossless:
                entries, exits = self.counts[(port, prio)]
                self.log.info("port %d priority %d: %d XOFF and %d XON in the PFC frames, paused %d cycles", port,
                              prio, entries, exits, self.partners[port].paused_cycles[prio])
            gaps = self.refresh_gaps[port]
            if gaps:
                self.log.info("port %d: %d PFC frames, XOFF frames at most %d cycles apart", port,
                              len(self.pfc_log[port]), max(gaps))
        self.log.info("lossless queue-cycles in XOFF: %d by the low bound, %d by the certain bound that the "
                      "checks use", self.xoff_cycles["low"], self.xoff_cycles["certain"])
        low = self.latencies["low"]
        high = self.latencies["high"]
        determined = [c.latency for c in self.crossings if c.latency is not None and c.bound == "low" and c.exact]
        if low:
            self.log.info("XOFF request after the header of the crossing frame: worst %d cycles over %d crossings "
                          "(latest candidate frame), worst %d over %d where both bounds cross on the same frame, "
                          "worst %d from the earliest candidate frame", max(low), len(low),
                          max(determined) if determined else -1, len(determined), max(high) if high else -1)
        return {"low": max(low) if low else None, "determined": max(determined) if determined else None,
                "high": max(high) if high else None}

    def check_crossings(self, minimum, ports=None):
        for port in ports if ports is not None else range(self.num_ports):
            for prio in self.lossless:
                entries, exits = self.counts[(port, prio)]
                if entries < minimum or exits < minimum:
                    self.error(f"port {port} priority {prio} crossed XOFF {entries} and XON {exits} times, "
                               f"at least {minimum} each required")

    def check_latencies(self, required=True):
        for crossing in self.open_crossings:
            record = crossing.record
            if crossing.bound == "low" and len(record.beat_cycles) > self.header_beat(record):
                self.error(f"port {crossing.port} priority {crossing.prio}: no PFC frame carried the XOFF of the "
                           f"frame that started at cycle {record.start_cycle}")
        if required and not self.latencies["low"]:
            self.error("no XOFF crossing was measured")

    async def check_no_lossless_drop(self):
        for port in range(self.num_ports):
            for prio in self.lossless:
                for reason in ("POOL", "CAP"):
                    seen = await self.read64(regs.drop_stat(8 * port + prio, reason))
                    if seen:
                        self.error(f"{seen} lossless drops of port {port} priority {prio} for {reason}")
                    if self.model.drop_stats[8 * port + prio][reason]:
                        self.error(f"the model drops lossless frames of port {port} priority {prio} for {reason}")

    def set_pfc_counters(self):
        for port in range(self.num_ports):
            xoff = sum(1 for *_, pfc in self.pfc_log[port] if pfc["times"] and any(pfc["times"]))
            self.model.port_stats[port]["PFC_XOFF_FRAMES"] = xoff
            self.model.port_stats[port]["PFC_XON_FRAMES"] = len(self.pfc_log[port]) - xoff

    async def pending_partner(self, limit=0):
        while sum(len(queue) for partner in self.partners for queue in partner.queues.values()) > limit:
            await ClockCycles(self.dut.clk, 64)

    def _source_pending(self, port):
        return self.partners[port].pending()


__all__ = ["PartnerEnv", "Partner", "parse_pfc", "HOST_STAGE_CELLS", "XOFF_LIMIT", "BUILDS"]


# queue pairs of the partner tests: received priority 3, the same with its scheduling moved to 5, and 4
QP_PLAIN = 0x000301
QP_OVERRIDE = 0x000302
QP_FOUR = 0x000401
QPNS = (QP_PLAIN, QP_OVERRIDE, QP_FOUR)
OVERRIDE_PRIO = 5


# RC RDMA READ response First, Middle, Last and Only
READ_OPCODES = (0x0D, 0x0E, 0x0F, 0x10)


def read_sized(qpn, length, psn, tags, opcode):
    """A READ response of length bytes without FCS, or its shortest."""
    base = len(packets.roce(qpn, psn=psn, opcode=opcode, tags=tags))
    payload = bytes((psn + i) & 0xFF for i in range(max(length - base, 0)))
    return packets.roce(qpn, psn=psn, opcode=opcode, payload=payload, tags=tags, pad_to=length)


class Traffic:
    """Frames for the partners: RoCEv2 on the lossless priorities and UDP on the default priority. With a
    read_share, that share of the RoCEv2 frames are READ responses."""

    def __init__(self, rng, max_frame, read_share=0.0):
        self.rng = rng
        self.max_frame = max_frame
        self.psn = {}
        self.index = 0
        self.read_share = read_share
        self.reads = 0

    def roce(self, qpn, prio, length=None):
        rng = self.rng
        if length is None:
            length = rng.choice([rng.randint(64, 300), rng.randint(300, 2000), rng.randint(2000, self.max_frame - 4)])
        psn = self.psn.get(qpn, 0)
        self.psn[qpn] = psn + 1
        if self.read_share and rng.random() < self.read_share:
            self.reads += 1
            return read_sized(qpn, length, psn, [(0x8100, prio, 10 + prio)], rng.choice(READ_OPCODES))
        return packets.roce_sized(qpn, length, psn=psn, tags=[(0x8100, prio, 10 + prio)])

    def lossy(self, length=None):
        self.index += 1
        if length is None:
            length = self.rng.randint(64, 1500)
        return packets.udp_sized(length, seed=self.index)

    def lossless_qp(self, prio):
        if prio == 3:
            return self.rng.choice([QP_PLAIN, QP_OVERRIDE])
        return QP_FOUR if prio == 4 else QP_PLAIN


def mixed_stalls(rng, busy, run, stall):
    """Stretches of short random stalls between long stalls."""
    while True:
        for _ in range(rng.randint(*run)):
            yield rng.random() < busy
        for _ in range(rng.randint(*stall)):
            yield True


async def bring_up(env, ports, shared_pool, floor, xoff, xon, alpha, max_frame, headroom, refresh, pause_quanta,
                   quanta=None, strict=0, watchdog_time=0, int_enable=1 << regs.INT_LOSSLESS_DROP, floors=None,
                   telem=False, carve=0):
    await env.reset()
    await env.wait_init()
    await env.write(regs.SHARED_POOL, shared_pool)
    await env.write(regs.INT_ENABLE, int_enable)
    await env.write(regs.WATCHDOG_TIME, watchdog_time)
    await env.write(regs.STRICT_MASK, strict)
    for prio, quantum in (quanta or {}).items():
        await env.write(regs.DRR_QUANTUM + 4 * prio, quantum)
    lossless = sum(1 << prio for prio in env.lossless)
    for port in range(env.num_ports):
        for prio in range(8):
            await env.write(regs.queue_reg(port, prio, regs.Q_ALPHA), alpha)
            await env.write(regs.queue_reg(port, prio, regs.Q_FLOOR), (floors or {}).get(prio, floor))
            if prio in env.lossless:
                await env.write(regs.queue_reg(port, prio, regs.Q_XOFF), xoff)
                await env.write(regs.queue_reg(port, prio, regs.Q_XON), xon)
        await env.write(regs.port_reg(port, regs.P_CFG), (lossless << 8) if port in ports else 0)
        await env.write(regs.port_reg(port, regs.P_MAX_FRAME), max_frame)
        await env.write(regs.port_reg(port, regs.P_MAC_LO), env.port_macs[port] & 0xFFFFFFFF)
        await env.write(regs.port_reg(port, regs.P_MAC_HI), env.port_macs[port] >> 32)
        await env.write(regs.port_reg(port, regs.P_HEADROOM), headroom if port in ports else 0)
        await env.write(regs.port_reg(port, regs.P_PAUSE_QUANTA), pause_quanta)
        await env.write(regs.port_reg(port, regs.P_REFRESH), refresh)
        if carve:
            await env.write(regs.port_reg(port, regs.P_CARVE), carve)
    await env.write(regs.COMMIT, 1)
    await env.qp_install(QP_PLAIN)
    await env.qp_install(QP_OVERRIDE, ovr_en=True, ovr_prio=OVERRIDE_PRIO)
    await env.qp_install(QP_FOUR)
    if telem:
        for port in range(env.num_ports):
            await env.telem_enable(port, 1)
    await env.enable_ports((1 << env.num_ports) - 1)


async def zero_loss(env, traffic, ports, minimum, traffic_cycles, stalls, lossy_share=0.25):
    """Keeps every lossless priority of the ports loaded until each crossed XOFF and XON minimum times."""
    env.host.set_pause_generator(stalls)
    start = env.cycle

    def done():
        return all(min(env.counts[(port, prio)]) >= minimum for port in ports for prio in env.lossless)

    while not done() and env.cycle - start < traffic_cycles:
        for port in ports:
            partner = env.partners[port]
            for prio in env.lossless:
                while len(partner.queues[prio]) < 3:
                    qpn = traffic.lossless_qp(prio)
                    partner.add(prio, traffic.roce(qpn, prio))
            if len(partner.queues[0]) < 2 and traffic.rng.random() < lossy_share:
                partner.add(0, traffic.lossy())
        await ClockCycles(env.dut.clk, 256)
    env.log.info("traffic phase of %d cycles", env.cycle - start)

    # let the partners finish, then empty the block
    env.host.clear_pause_generator()
    env.host.pause = False
    await env.pending_partner()
    await env.drain_driven(quiet_cycles=20000)


def check_carved(env, traffic, carve):
    """Every READ response carved, each by both bounds of the model's carve use, so the block carved it too."""
    stats = env.model.port_stats
    admitted = [stats[port]["CARVE_ADMIT"] for port in range(env.num_ports)]
    missed = [stats[port]["CARVE_MISS"] for port in range(env.num_ports)]
    env.log.info("CARVE %d a port: %d READ responses made, CARVE_ADMIT by port %s, CARVE_MISS by port %s, largest "
                 "carve use by port %s", carve, traffic.reads, admitted, missed, env.peak_carve)
    if not sum(admitted):
        env.error("no READ response was carved")
    if sum(missed):
        env.error(f"READ responses missed the carve: {missed}")
    undecided = env.model.carve_undecided
    if undecided:
        port, cycle, low, high, cells = undecided[0]
        env.error(f"{len(undecided)} carve decisions undetermined, first on port {port} at cycle {cycle}: "
                  f"{cells} cells with the carve use between {low} and {high}")


async def zero_loss_carve(dut, make_env, setup, seed, response, ports, carve, max_frame, minimum, traffic_cycles,
                          bound, busy, stall, lossy_share=0.25, read_share=0.3):
    """The zero-loss case with CARVE set on every port and a share of READ responses on the lossless
    priorities."""
    env, headroom = make_env(dut, seed, response)
    rng = random.Random(seed)
    traffic = Traffic(rng, max_frame, read_share=read_share)

    async def body():
        await setup(env, headroom, carve=carve)
        stalls = mixed_stalls(rng, busy, (300, 3000), stall)
        await zero_loss(env, traffic, ports, minimum, traffic_cycles, stalls, lossy_share)
        check_carved(env, traffic, carve)
        await finish_lossless(env, minimum)

    await watchdog(body(), bound)


def check_stamped(env):
    """With TELEM.EN set on every port before the traffic, every packet carries a trailer."""
    env.log.info("%d of %d packets stamped", len(env.stamps), env.received)
    if len(env.stamps) != env.received:
        env.error(f"{len(env.stamps)} of {env.received} packets carry a trailer with TELEM.EN set on every port")


async def finish_lossless(env, minimum=None, ports=None, qpns=QPNS, paused=True, allowed=(), crossed=True):
    if minimum is not None:
        env.check_crossings(minimum, ports)
    env.check_latencies(crossed)
    for port in ports if ports is not None else range(env.num_ports):
        for prio in env.lossless:
            if paused and not env.partners[port].paused_cycles[prio]:
                env.error(f"the partner of port {port} never paused priority {prio}")
    not_forwarded = [record for port in range(env.num_ports) for record in env.driver.ports[port].sent
                     if record.outcome is not None and not record.outcome.forwarded and
                     record.outcome.reason not in allowed]
    if not_forwarded:
        env.error(f"{len(not_forwarded)} frames not forwarded, first: {not_forwarded[0].outcome.reason}")
    status = await env.read(regs.INT_STATUS)
    if status & (1 << regs.INT_LOSSLESS_DROP):
        env.error("INT_STATUS has the lossless drop cause set")
    await env.check_no_lossless_drop()
    env.set_pfc_counters()
    env.summary()
    await env.finish(qpns=qpns, expect_pfc=True)
