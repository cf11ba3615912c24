import logging
import os
import random
import sys
from collections import deque
from itertools import compress

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from kpmac import FrameQueue, MacDriver, WireFrame, wire_record  # noqa: E402
from kpmodel import KpModel, Meta, QpEntry, packets, qp_data, regs, telem  # noqa: E402

CLK_NS = 3
# stages of the reset synchronizer in kp_top
RESET_STAGES = 2
# with the cycle in which rst_n rises as cycle 0, qacceptn rises at this edge after the rise (qreqn high), and the
# register port accepts from this cycle
RESET_ACCEPT_EDGE = 5
FIRST_ACCESS_CYCLE = 5
HOST_BYTES = 64
RESP_OKAY = 0
RESP_SLVERR = 2


class CheckError(AssertionError):
    pass


class HostTiming:
    def __init__(self, end, offers, quiet):
        self.end = end
        self.offers = offers
        self.quiet = quiet


def random_pause(rng, busy):
    """Pause generator that stalls about busy of the cycles."""
    while True:
        yield rng.random() < busy


def burst_pause(rng, run, stall):
    """Long runs of ready and long stalls."""
    while True:
        for _ in range(rng.randint(1, run)):
            yield False
        for _ in range(rng.randint(1, stall)):
            yield True


class BeatSink(AxiStreamSink):
    """AxiStreamSink that reads each bus signal once a beat.

    The library reads tdata, tkeep and tuser once per byte lane, which costs a 64-lane host beat 192 reads of
    wide signals. The frames it builds, its pause and its wake-up are the library's.
    """

    async def _run(self):
        bus = self.bus
        lanes = self.byte_lanes
        if self.byte_size != 8 or not all(hasattr(bus, name) for name in ("tready", "tvalid", "tlast", "tkeep")):
            raise ValueError("BeatSink takes byte lanes with tready, tvalid, tlast and tkeep")
        has_tuser = hasattr(bus, "tuser")
        has_tid = hasattr(bus, "tid")
        has_tdest = hasattr(bus, "tdest")
        full_keep = (1 << lanes) - 1
        all_kept = [1] * lanes
        frame = None
        driven = None
        self.active = False
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)

            await clock_edge_event

            tready_sample = bus.tready.value
            tvalid_sample = bus.tvalid.value

            if tready_sample and tvalid_sample:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True

                frame.tdata.extend(int(bus.tdata.value).to_bytes(lanes, "little"))
                keep = int(bus.tkeep.value)
                frame.tkeep.extend(all_kept if keep == full_keep else [(keep >> lane) & 1 for lane in range(lanes)])
                if has_tid:
                    frame.tid.extend([int(bus.tid.value)] * lanes)
                if has_tdest:
                    frame.tdest.extend([int(bus.tdest.value)] * lanes)
                if has_tuser:
                    frame.tuser.extend([int(bus.tuser.value)] * lanes)

                if bus.tlast.value:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)

            paused = self.full() or pause_sample
            # a write wakes the whole model once more in the cycle, so an unchanged tready is not written
            ready = not paused
            if ready != driven:
                bus.tready.value = ready
                driven = ready
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


class KpEnv:
    def __init__(self, dut, seed=1, num_ports=1, mac_w=None, wire_rate=None, hold_in_reset=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.num_ports = num_ports
        self.model = KpModel(num_ports)
        self.errors = []
        self.cycle = 0
        self.first_edge_ps = None
        # called as listener(cycle) when rst_n falls, with the first cycle that ends in reset
        self.reset_listeners = []

        dut.rst_n.value = Immediate(1)
        # A two-state start can put the synchronized reset at 0, and rst_n falling then
        # gives that net no edge, so registers behind closed clock gates keep their start
        # values through reset. The synchronizer of the RTL starts released instead, so the
        # fall of rst_n is an edge, as it is from X. A netlist has no such scope and starts
        # from X.
        if hasattr(dut, "u_reset_sync"):
            for stage in range(RESET_STAGES):
                dut.u_reset_sync.g_stage[stage].sync_q.value = Immediate(1)
        else:
            self.log.info("no reset synchronizer scope, so the start values are left as they are")
        dut.qreqn.value = 1
        dut.scan_en.value = 0
        dut.pfc_gnt.value = 0
        dut.pfc_tready.value = 1
        dut.cr_tvalid.value = 0
        dut.cr_tdata.value = 0
        dut.cnp_tready.value = 1
        dut.clk.value = Immediate(0)
        self.clock_started = False

        # by default the mac keeps its frame across a reset, as a real link does
        mac_w = mac_w or len(dut.mac_rx_tdata) // num_ports
        self.driver = MacDriver(self, num_ports, mac_w, wire_rate, hold_in_reset)
        # the mac buses are idle, not floating, from time zero
        self.driver._drive()
        self.mac_queues = [FrameQueue(self.driver, port) for port in range(num_ports)]
        for port in range(num_ports):
            self.driver.set_source(port, self.mac_queues[port])
        self.mac = self.mac_queues[0]
        self.enabled_ports = 0
        self.host = BeatSink(AxiStreamBus.from_prefix(dut, "host"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.host.log.setLevel("WARNING")
        self.pfc = None
        if num_ports == 1:
            self.pfc = BeatSink(AxiStreamBus.from_prefix(dut, "pfc"), dut.clk, dut.rst_n,
                                     reset_active_level=False)
            self.pfc.log.setLevel("WARNING")
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel("WARNING")

        # scoreboard
        self.expected = {}
        self.received = 0
        self.host_bytes = 0
        self.first_host_cycle = None
        self.last_host_cycle = None
        self.keep_delivered = False
        self.delivered = []

        # credit return
        self.credit_queue = deque()
        self.credit_hold = False
        self.credit_echo = True
        self.credit_gap = 3
        self.credits_returned = 0

        # cnp and pfc
        self.cnp_seen = []
        self.cnp_ready_busy = 0.0
        self.pfc_frames = []
        self.pfc_grant_delay = 4

        self.in_reset = True
        self.port_up = False
        self.reset_cycle = 0
        self.next_label = None
        self.decision_delay = 4
        self.verdict_delay = 4

        # telemetry: exact depths are asked for by the frame (record.exact) or for every frame admitted, or
        # delivered, while a flag is set
        self.telem_check = True
        self.telem_exact_enq = False
        self.telem_exact_deq = False
        # ENQ_DEPTH is also held exact wherever the model's timing shows that no cell or charge of the queue can
        # have left between the first charged frame and the packet's decision
        self.telem_enq_condition = False
        self.stamps = []
        # bounded, because an environment that puts its packets together itself never takes these
        self.host_timing = deque(maxlen=4096)
        self.host_timing_event = Event()
        self.last_mac_beat = 0
        self.quiet_beats = 0
        self.driver.frame_listeners.append(self._frame_end)
        self.driver.beat_listeners.append(self._mac_beat)

        cocotb.start_soon(self._cycle_counter())
        cocotb.start_soon(self._host_monitor())
        cocotb.start_soon(self._credit_driver())
        cocotb.start_soon(self._cnp_sink())
        cocotb.start_soon(self._pfc_mac())
        cocotb.start_soon(self._pfc_monitor())
        cocotb.start_soon(self._protocol_monitor())
        cocotb.start_soon(self._host_watch())
        cocotb.start_soon(self._mac_driver())

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    def check(self):
        # the last packets' bounds wait for host beats that will not come
        self.model.telem.depths.flush()
        if self.errors:
            raise CheckError(f"{len(self.errors)} check failures, first: {self.errors[0]}")

    # background tasks
    async def _mac_driver(self):
        # a subclass may set up its own driver in its constructor, which has run by now
        await self.driver.run()

    async def _cycle_counter(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            if self.first_edge_ps is None:
                self.first_edge_ps = round(get_sim_time("ps"))

    def edge_index(self, time_ps=None):
        """Number of the last rising edge of clk at or before time_ps (now by default), as self.cycle counts."""
        time_ps = round(get_sim_time("ps") if time_ps is None else time_ps)
        if self.first_edge_ps is None or time_ps < self.first_edge_ps:
            return 0
        return (time_ps - self.first_edge_ps) // (CLK_NS * 1000) + 1

    def edge_time(self, index):
        """Simulation time in ps of rising edge index."""
        return self.first_edge_ps + (index - 1) * CLK_NS * 1000

    async def _host_monitor(self):
        while True:
            frame = await self.host.recv(compact=False)
            if self.telem_check:
                frame.offers = await self._host_offers(frame)
            self._host_packet(frame)

    async def _host_offers(self, frame):
        """Offer cycles of the beats of a packet that the sink has put together, from the host watch."""
        end = frame.sim_time_end
        for attempt in range(2):
            while self.host_timing and self.host_timing[0].end < end:
                self.host_timing.popleft()
            if self.host_timing and self.host_timing[0].end == end:
                timing = self.host_timing.popleft()
                frame.quiet = timing.quiet
                return timing.offers
            if attempt == 0:
                self.host_timing_event.clear()
                await First(self.host_timing_event.wait(), RisingEdge(self.dut.clk))
        return None

    async def _host_watch(self):
        """The cycle in which each host beat is first offered, and every accepted beat."""
        dut = self.dut
        edge = RisingEdge(dut.clk)
        tvalid, tready, tlast = dut.host_tvalid, dut.host_tready, dut.host_tlast
        offers = []
        offered = False
        quiet = 0
        while self.telem_check:
            await edge
            if self.in_reset:
                offers = []
                offered = False
                continue
            if not int(tvalid.value):
                offered = False
                continue
            cycle = self.edge_index()
            if not offered:
                if not offers:
                    quiet = self.quiet_beats
                offers.append(cycle)
                offered = True
            if int(tready.value):
                offered = False
                self.model.telem.enable.beat_accepted(cycle)
                if cycle >= self.last_mac_beat + telem.DECIDE_CYCLES[self.num_ports]:
                    self.quiet_beats += 1
                if int(tlast.value):
                    self.host_timing.append(HostTiming(get_sim_time(), offers, quiet))
                    self.host_timing_event.set()
                    offers = []

    def _host_packet(self, frame):
        lanes = len(frame.tdata)
        beats = lanes // HOST_BYTES
        data = bytes(compress(frame.tdata, frame.tkeep))
        tuser = [frame.tuser[beat * HOST_BYTES] for beat in range(beats)]
        first, last = tuser[0], tuser[-1]
        meta = Meta.unpack(first, last)
        self.received += 1
        self.host_bytes += len(data)
        if self.first_host_cycle is None:
            self.first_host_cycle = self.cycle
        self.last_host_cycle = self.cycle

        # tuser bits without a field are zero
        meta_mask = (1 << (telem.TUSER_BIT + 1)) - 1
        ecc_bit = 1 << 95
        for index, value in enumerate(tuser):
            allowed = 0
            if index == 0:
                allowed |= meta_mask
            if index == beats - 1:
                allowed |= ecc_bit
            if value & ~allowed:
                self.error(f"host packet {self.received}: tuser 0x{value:x} on beat {index} has bits outside its fields")
        for beat in range(beats - 1):
            if not all(frame.tkeep[beat * HOST_BYTES:(beat + 1) * HOST_BYTES]):
                self.error(f"host packet {self.received}: partial tkeep before the last beat")

        key = (meta.port, meta.qprio)
        queue = self.expected.get(key)
        if not queue:
            self.error(f"unexpected host packet: queue {key}, {len(data)} bytes, meta {meta}")
            return
        expected = queue.popleft()
        body = data
        if meta.telem:
            body = data[:meta.length]
            size = meta.length + telem.TRAILER_BYTES
            if len(data) != size or beats != telem.host_beats(meta.length, True):
                self.error(f"host packet {self.received} on queue {key}: {len(data)} bytes in {beats} beats with "
                           f"a trailer, {size} bytes in {telem.host_beats(meta.length, True)} expected")
        if body != expected.data:
            diff = next((i for i in range(min(len(body), len(expected.data))) if body[i] != expected.data[i]),
                        min(len(body), len(expected.data)))
            self.error(f"host packet on queue {key}: data differs at byte {diff} "
                       f"(length {len(body)}, expected {len(expected.data)})")
        if meta != expected.meta:
            self.error(f"host packet on queue {key}: metadata {meta}, expected {expected.meta}")
        if self.telem_check:
            self._telem_packet(getattr(frame, "offers", None), meta, data, expected, getattr(frame, "quiet", 0))
        self.model.delivered(expected.meta, expected.cells_used)
        if self.keep_delivered:
            self.delivered.append((meta, data))
        # a carved READ response is charged no QP cells, so it has no credit to return
        if meta.roce and self.credit_echo and meta.cells:
            self.credit_queue.append((meta.qpn, meta.gen, meta.cells))

    def _telem_packet(self, offers, meta, data, expected, quiet=0):
        """The trailer against the enable each packet may sample and the depths the model gives."""
        telemetry = self.model.telem
        label = f"host packet {self.received} (port {meta.port}, queue {meta.aprio}, {meta.length} bytes)"
        if not offers:
            if meta.telem or any(telemetry.enable.value(port) for port in range(self.num_ports)):
                self.error(f"{label}: no beat timing from the host watch, so its trailer cannot be checked")
            return
        allowed = telemetry.enable.allowed(meta.port, offers[0])
        if meta.telem not in allowed:
            self.error(f"{label}: bit 93 is {int(meta.telem)} with its first beat offered in cycle {offers[0]}, "
                       f"TELEM.EN allows {sorted(int(value) for value in allowed)}")
        depths = telemetry.depths
        if not meta.telem:
            depths.delivered(expected, offers)
            return
        if depths.frame(expected) is None:
            self.error(f"{label}: stamped, and the model has no arrival of its frame")
            return

        fields = telem.parse_trailer(data[meta.length:meta.length + telem.TRAILER_BYTES])
        exact = set(getattr(expected, "exact", ()))
        if self.telem_exact_deq:
            exact.add("deq")
        stamp = telem.Stamp(meta, fields.enq, fields.deq, None, offers[0], outcome=expected)
        if "enq" in exact:
            stamp.enq_exact = telem.saturate(expected.enq_depth)
        if "deq" in exact:
            stamp.deq_exact = telem.saturate(depths.deq_exact(expected, offers[0]))
            if quiet < telem.READ_AHEAD_BEATS:
                self.error(f"{label}: an exact DEQ_DEPTH is asked for, but only {quiet} host beats were accepted "
                           f"from {telem.DECIDE_CYCLES[self.num_ports]} cycles after the last MAC beat to its first "
                           "beat")
        self.stamps.append(stamp)

        if fields.reserved:
            self.error(f"{label}: trailer reserved bits 0x{fields.reserved:x}")
        for name, seen, wanted in (("ENQ_DEPTH", fields.enq, stamp.enq_exact),
                                   ("DEQ_DEPTH", fields.deq, stamp.deq_exact)):
            if wanted is not None and seen != wanted:
                self.error(f"{label}: {name} {seen}, the model gives exactly {wanted}")

        def check_bounds(bounds):
            stamp.bounds = bounds
            if self.telem_enq_condition:
                stamp.enq_condition = depths.enq_exact(expected)
            if stamp.enq_condition is not None:
                wanted = telem.saturate(stamp.enq_condition)
                if fields.enq != wanted:
                    self.error(f"{label}: ENQ_DEPTH {fields.enq}, the model's release points give exactly {wanted}")
                if stamp.enq_exact is not None and stamp.enq_exact != wanted:
                    self.error(f"{label}: the model's exact ENQ_DEPTH {stamp.enq_exact} differs from {wanted} of "
                               "its release points")
            for name, seen, window, wanted in (("ENQ_DEPTH", fields.enq, bounds.enq, stamp.enq_exact),
                                               ("DEQ_DEPTH", fields.deq, bounds.deq, stamp.deq_exact)):
                if not window.holds(seen):
                    self.error(f"{label}: {name} {seen} outside its window, {telem.saturate(window.low)} to "
                               f"{telem.saturate(window.high)}")
                if wanted is not None and not window.holds(wanted):
                    self.error(f"{label}: the model's exact {name} {wanted} is outside its own window "
                               f"{window.low} to {window.high}")

        depths.delivered(expected, offers, check_bounds)

        # the bytes before the trailer still make a frame that passes its checks, unless an uncorrectable
        # error leaves part of it undefined
        if meta.ecc:
            return
        problems = telem.frame_problems(data[:meta.length])
        if problems:
            sent = getattr(expected, "wire", None)
            before = telem.frame_problems(sent[:-4]) if sent is not None else {}
            for check, detail in problems.items():
                if check not in before:
                    self.error(f"{label}: {check} fails over bytes 0 to {meta.length - 1} ({detail})")

    def _mac_beat(self, port, record, beat):
        self.last_mac_beat = self.edge_index()
        self.quiet_beats = 0

    def _frame_end(self, port, record, cycle):
        if record.outcome is not None:
            self.model.telem.depths.ended(record.outcome, self.edge_index())

    async def _credit_driver(self):
        dut = self.dut
        while True:
            if self.credit_queue and not self.credit_hold and not self.in_reset:
                qpn, gen, cells = self.credit_queue.popleft()
                dut.cr_tdata.value = (cells << 32) | (self.rng.randint(0, 15) << 28) | (gen << 24) | qpn
                dut.cr_tvalid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    if self.in_reset:
                        break
                    if dut.cr_tready.value:
                        self.model.credit_return(qpn, gen, cells)
                        self.credits_returned += 1
                        break
                dut.cr_tvalid.value = 0
                for _ in range(self.rng.randint(0, self.credit_gap)):
                    await RisingEdge(dut.clk)
            else:
                await RisingEdge(dut.clk)

    async def send_credit(self, qpn, gen, cells):
        """One return now, outside the echo queue."""
        dut = self.dut
        dut.cr_tdata.value = (cells << 32) | (gen << 24) | qpn
        dut.cr_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.cr_tready.value:
                break
        dut.cr_tvalid.value = 0
        self.model.credit_return(qpn, gen, cells)
        self.credits_returned += 1

    async def _cnp_sink(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        tvalid, tready, tdata = dut.cnp_tvalid, dut.cnp_tready, dut.cnp_tdata
        driven = None
        while True:
            # a write of the value already driven is left out, because a write each cycle was most of this loop
            ready = int(self.rng.random() >= self.cnp_ready_busy)
            if ready != driven:
                tready.value = ready
                driven = ready
            await edge
            if tvalid.value and tready.value:
                value = int(tdata.value)
                self.cnp_seen.append((value & 0xFFFFFF, (value >> 24) & 3))

    async def _pfc_mac(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.pfc_req.value) & 1:
                for _ in range(self.pfc_grant_delay):
                    await RisingEdge(dut.clk)
                dut.pfc_gnt.value = 1
                await RisingEdge(dut.clk)
                dut.pfc_gnt.value = 0
                # wait for the frame before looking at the request again
                while not (int(dut.pfc_tvalid.value) & 1 and int(dut.pfc_tready.value) & 1 and
                           int(dut.pfc_tlast.value) & 1):
                    await RisingEdge(dut.clk)

    async def _pfc_monitor(self):
        while True:
            frame = await self.pfc.recv()
            data = bytes(frame.tdata)
            self.pfc_frames.append(packets.parse_pfc(data))
            if len(data) != 60:
                self.error(f"PFC frame of {len(data)} bytes")

    async def _protocol_monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        tvalid, tready, tdata, tkeep, tlast, tuser = (dut.host_tvalid, dut.host_tready, dut.host_tdata,
                                                      dut.host_tkeep, dut.host_tlast, dut.host_tuser)
        held = None
        while True:
            await edge
            if self.in_reset:
                held = None
                continue
            stalled = bool(tvalid.value) and not tready.value
            if held is None and not stalled:
                continue
            now = (int(tdata.value), int(tkeep.value), int(tlast.value), int(tuser.value))
            if held is not None and now != held:
                self.error(f"host outputs changed while stalled at cycle {self.cycle}")
            held = now if stalled else None

    # registers
    async def write(self, addr, value, model=True):
        port = self.telem_port(addr)
        response = None
        if port is not None and model:
            response = cocotb.start_soon(self._response_cycle(addr))
        resp = await self.axil.write(addr, int(value).to_bytes(4, "little"))
        if int(resp.resp) != RESP_OKAY:
            self.error(f"write 0x{addr:04x}: response {resp.resp}")
        if model:
            self.model.write(addr, value)
        if response is not None:
            self.model.telem.enable.written(port, value & regs.TELEM_EN, await response)

    def telem_port(self, addr):
        """The port whose TELEM register is at addr, or None."""
        for port in range(self.num_ports):
            if addr & 0xFFFC == regs.port_reg(port, regs.P_TELEM):
                return port
        return None

    async def _response_cycle(self, addr):
        """Cycle in which s_axil_bvalid rises for the write to addr that starts next."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if (int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value) and
                    int(dut.s_axil_awaddr.value) & 0xFFFC == addr & 0xFFFC):
                break
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axil_bvalid.value):
                return self.edge_index()

    async def telem_enable(self, port, value=1):
        await self.write(regs.port_reg(port, regs.P_TELEM), value)

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        if int(resp.resp) != RESP_OKAY:
            self.error(f"read 0x{addr:04x}: response {resp.resp}")
        return int.from_bytes(resp.data, "little")

    async def read_resp(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def write_resp(self, addr, value):
        resp = await self.axil.write(addr, int(value).to_bytes(4, "little"))
        return int(resp.resp)

    async def read64(self, addr):
        low = await self.read(addr)
        high = await self.read(addr + 4)
        return (high << 32) | low

    async def qp_wait(self):
        for _ in range(1000):
            if not (await self.read(regs.QP_CMD)) & regs.QP_CMD_BUSY:
                return
        raise CheckError("QP_CMD.BUSY stuck")

    async def qp_write(self, index, value):
        await self.write(regs.QP_INDEX, index)
        await self.write(regs.QP_DATA_LO, value & 0xFFFFFFFF)
        await self.write(regs.QP_DATA_HI, value >> 32)
        await self.write(regs.QP_CMD, regs.QP_CMD_WRITE)
        await self.qp_wait()

    async def qp_install(self, qpn, **fields):
        await self.qp_write(qpn & 0xFFF, qp_data(qpn, **fields))

    async def qp_remove(self, qpn):
        await self.qp_write(qpn & 0xFFF, qp_data(qpn, valid=False))

    async def qp_read(self, index):
        await self.write(regs.QP_INDEX, index, model=False)
        await self.write(regs.QP_CMD, regs.QP_CMD_READ, model=False)
        await self.qp_wait()
        low = await self.read(regs.QP_DATA_LO)
        high = await self.read(regs.QP_DATA_HI)
        return QpEntry.unpack((high << 32) | low)

    # bring-up
    async def reset(self, cycles=8):
        self.in_reset = True
        self.port_up = False
        self.dut.rst_n.value = 0
        for listener in self.reset_listeners:
            listener(self.edge_index() + 1)
        if not self.clock_started:
            # a falling edge of rst_n resets the synchronizer before the first clock edge
            await Timer(1, "ns")
            cocotb.start_soon(Clock(self.dut.clk, CLK_NS, "ns").start(start_high=False))
            self.clock_started = True
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.reset_cycle = self.cycle
        self.model.reset()
        self.expected.clear()
        self.credit_queue.clear()
        self.cnp_seen.clear()
        self.pfc_frames.clear()
        self.host_timing.clear()
        self.in_reset = False

    async def wait_init(self, max_polls=2000):
        for _ in range(max_polls):
            if (await self.read(regs.STATUS)) & regs.STATUS_QP_INIT_DONE:
                return
            await ClockCycles(self.dut.clk, 16)
        raise CheckError("STATUS.QP_INIT_DONE never rose")

    async def configure(self, shared_pool=14000, alpha=3, floors=None, queue_regs=None, port_regs=None,
                        global_regs=None):
        await self.write(regs.SHARED_POOL, shared_pool)
        for prio in range(8):
            await self.write(regs.queue_reg(0, prio, regs.Q_ALPHA), alpha)
            if floors:
                await self.write(regs.queue_reg(0, prio, regs.Q_FLOOR), floors[prio])
        for (prio, offset), value in (queue_regs or {}).items():
            await self.write(regs.queue_reg(0, prio, offset), value)
        for offset, value in (port_regs or {}).items():
            await self.write(regs.port_reg(0, offset), value)
        for addr, value in (global_regs or {}).items():
            await self.write(addr, value)
        await self.write(regs.COMMIT, 1)

    async def enable(self, ports=1):
        ctrl = self.model.regs[regs.CTRL]
        await self.write(regs.CTRL, (ctrl & ~0xF) | ports)
        self.enabled_ports = ports
        self.port_up = True

    async def bring_up(self, qpns=(), idle_frame=True, **config):
        await self.reset()
        await self.wait_init()
        await self.configure(**config)
        for qpn in qpns:
            await self.qp_install(qpn)

        # Link traffic before the port is enabled, which a disabled port must discard without a count.
        # Tests of the first frame after reset turn it off.
        if idle_frame:
            await self.send(packets.udp_sized(100))
            await self.mac.wait()
            await ClockCycles(self.dut.clk, 20)
        await self.enable()

    # traffic
    async def send(self, frame, fcs_error=False, port=0, label=None):
        """Frame without FCS: the model decides, the mac source sends it with its FCS."""
        wire = packets.with_fcs(frame)
        return await self.send_wire(wire, fcs_error, port, label)

    async def send_wire(self, wire, fcs_error=False, port=0, label=None):
        """The model sees the frame when its first beat is accepted; outcome is set then."""
        if label is None:
            label, self.next_label = self.next_label, None
        record = wire_record(wire, port, fcs_error, label)
        self.mac_queues[port].append(record)
        return record

    def _model_receive(self, record):
        now_us = (self.cycle - self.reset_cycle) // 333
        decided, verdict = self.decision_cycles(record)
        outcome = self.model.receive(record.port, record.wire, record.fcs_error, now_us=now_us,
                                     aborted=record.aborted, cycle=decided, verdict_cycle=verdict)
        outcome.wire = record.wire
        outcome.exact = set(getattr(record, "exact", ()))
        if self.telem_exact_enq:
            outcome.exact.add("enq")
        self.model.telem.depths.started(outcome, self.edge_index())
        if outcome.forwarded:
            key = (outcome.meta.port, outcome.meta.qprio)
            self.expected.setdefault(key, deque()).append(outcome)
        record.outcome = outcome

    def decision_cycles(self, record, start=None):
        """Cycles of a frame's admission decision and verdict, from its first beat and a beat every cycle.

        The specification gives no latency from the MAC to either, so these are estimates, and a test that
        depends on held cells keeps its decisions well clear of them."""
        start = self.cycle if start is None else start
        beats = self.driver.beats(record)
        cell_beats = -(-64 // self.driver.beat_bytes)
        second_cell = min(2 * cell_beats, beats)
        return start + second_cell - 1 + self.decision_delay, start + beats - 1 + self.verdict_delay

    def pending(self):
        return sum(len(queue) for queue in self.expected.values())

    async def wait_pending(self, limit):
        """Waits until at most limit forwarded packets are still on their way to the host."""
        await self.mac.wait()
        while self.pending() > limit:
            await ClockCycles(self.dut.clk, 32)

    async def wait_mac(self):
        await self.mac.wait()

    async def drain(self, quiet_cycles=20000):
        """Host reads everything and every credit goes back; stops early when the host sees nothing new."""
        if self.mac is not None:
            await self.mac.wait()
        self.host.pause = False
        self.host.clear_pause_generator()
        self.credit_hold = False
        last_seen = self.received
        quiet_since = self.cycle
        while self.pending() or self.credit_queue or not self.host.idle():
            await ClockCycles(self.dut.clk, 64)
            if self.received != last_seen:
                last_seen = self.received
                quiet_since = self.cycle
            elif self.cycle - quiet_since > quiet_cycles and not self.credit_queue:
                self.error(f"drain: {self.pending()} packets still expected after {quiet_cycles} quiet cycles")
                break
        await ClockCycles(self.dut.clk, 200)
        self.model.telem.depths.flush()

    async def check_counters(self):
        for name, addr in self.model.counter_addrs():
            seen = await self.read64(addr)
            expected = self.model.counter(addr)
            if seen != expected:
                self.error(f"counter {name} at 0x{addr:04x}: read {seen}, model {expected}")

    async def check_idle_state(self, qpns=()):
        used = await self.read(regs.BUF_USED)
        charged = await self.read(regs.CHARGED)
        if used != 0:
            self.error(f"BUF_USED is {used} after the drain")
        if charged != 0:
            self.error(f"CHARGED is {charged} after the drain")
        await self.check_qps(qpns)

    async def check_qps(self, qpns):
        for qpn in qpns:
            seen = await self.qp_read(qpn & 0xFFF)
            model = self.model.qps[qpn & 0xFFF]
            for field in ("valid", "tag", "gen", "ovr_en", "ovr_prio", "limit", "occ"):
                if getattr(seen, field) != getattr(model, field):
                    self.error(f"QP 0x{qpn:06x} {field}: read {getattr(seen, field)}, model {getattr(model, field)}")

    async def finish(self, qpns=(), expect_pfc=False):
        """Checks that every test ends with."""
        await self.drain()
        await self.check_counters()
        await self.check_idle_state(qpns)
        if self.cnp_seen != self.model.cnp_requests:
            self.error(f"CNP requests {self.cnp_seen[:8]}..., model {self.model.cnp_requests[:8]}... "
                       f"({len(self.cnp_seen)} against {len(self.model.cnp_requests)})")
        if not expect_pfc and self.pfc_frames:
            self.error(f"{len(self.pfc_frames)} PFC frames in a lossy test")
        for key, queue in self.expected.items():
            if queue:
                self.error(f"{len(queue)} packets missing on queue {key}")
        self.check()

    def host_rate(self):
        if self.first_host_cycle is None or self.last_host_cycle == self.first_host_cycle:
            return 0.0, 0.0
        cycles = self.last_host_cycle - self.first_host_cycle
        return self.received / cycles, self.host_bytes * 8 / (cycles * CLK_NS)


class DrivenEnv(KpEnv):
    """Environment of several ports whose sources are set on the MAC driver by the test or a subclass.

    The MAC drops a frame in progress at a reset unless the driver is told to hold it.
    """

    def __init__(self, dut, seed, num_ports, mac_w, wire_bytes_per_cycle):
        super().__init__(dut, seed=seed, num_ports=num_ports, mac_w=mac_w, wire_rate=wire_bytes_per_cycle,
                         hold_in_reset=False)
        self.mac = None

    def start_driver(self):
        # the driver runs from construction on and asks its sources only once they hold frames
        return

    async def _pfc_mac(self):
        """Lossy ports never ask for a PFC frame."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.in_reset and int(dut.pfc_req.value):
                self.error(f"pfc_req 0x{int(dut.pfc_req.value):x} at cycle {self.cycle} with no lossless priority")
                while int(dut.pfc_req.value):
                    await RisingEdge(dut.clk)

    async def _pfc_monitor(self):
        return

    async def enable_ports(self, mask):
        await self.enable(mask)
        self.port_up = mask != 0

    async def drain_driven(self, quiet_cycles=20000):
        while self.driver.busy() or any(self._source_pending(port) for port in range(self.num_ports)):
            await RisingEdge(self.dut.clk)
        await self.drain(quiet_cycles)

    def _source_pending(self, port):
        source = self.driver.ports[port].source
        return bool(getattr(source, "pending", lambda: False)())


async def watchdog(coro, max_cycles):
    """Fails the test when coro runs longer than max_cycles clock cycles."""
    return await with_timeout(coro, max_cycles * CLK_NS, "ns")


__all__ = ["KpEnv", "DrivenEnv", "WireFrame", "wire_record", "CheckError", "watchdog", "random_pause", "burst_pause",
           "packets", "regs", "qp_data"]
