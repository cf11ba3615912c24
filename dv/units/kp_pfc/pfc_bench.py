"""Stimulus, MAC model and frame parsing around the PFC generator."""

import random
import re
import struct
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from scapy.contrib.mac_control import MACControlClassBasedFlowControl
from scapy.layers.l2 import Ether

from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
PRIOS = 8
CNT_W = 15
FRAME_BYTES = 60
PFC_DA = bytes.fromhex("0180c2000001")
REFRESH_W = 20
INCLUDE_DIR = Path(__file__).resolve().parents[3] / "rtl" / "include"


def load_params(*names):
    """Integer localparams of the include files, read with a regular expression."""
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*(?:\d+'[hdb])?([0-9A-Fa-f_]+)\s*;")
    for name in names:
        for line in (INCLUDE_DIR / name).read_text().splitlines():
            match = pattern.search(line)
            if match:
                text = match.group(2).replace("_", "")
                base = 16 if "'h" in line else 2 if "'b" in line else 10
                values[match.group(1)] = int(text, base)
    return values


P = load_params("kp_params.vh", "kp_stats.vh")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


@dataclass
class PfcFrame:
    port: int
    req_cycle: int
    gnt_cycle: int
    end_cycle: int = 0
    data: bytearray = field(default_factory=bytearray)
    beats: int = 0

    def parse(self):
        """Frame fields from scapy, cross-checked against a by-hand parse."""
        raw = bytes(self.data)
        packet = Ether(raw)
        assert packet.haslayer(MACControlClassBasedFlowControl), f"not a PFC frame: {raw.hex()}"
        pfc = packet[MACControlClassBasedFlowControl]
        enables = sum(int(getattr(pfc, f"c{i}_enabled")) << i for i in range(PRIOS))
        times = [int(getattr(pfc, f"c{i}_pause_time")) for i in range(PRIOS)]
        hand_da = raw[0:6]
        hand_sa = int.from_bytes(raw[6:12], "big")
        hand_type, hand_op, hand_cev = struct.unpack(">HHH", raw[12:18])
        hand_times = list(struct.unpack(">8H", raw[18:34]))
        assert hand_da == PFC_DA, f"destination {hand_da.hex()}"
        assert packet.dst == "01:80:c2:00:00:01"
        assert hand_type == 0x8808 and packet.type == 0x8808
        assert hand_op == 0x0101 and pfc._op_code == 0x0101
        assert hand_cev == enables, f"enable vector {hand_cev:#x} against scapy {enables:#x}"
        assert hand_times == times
        assert raw[34:60] == bytes(26), "padding is not zero"
        assert int(packet.src.replace(":", ""), 16) == hand_sa
        return {"sa": hand_sa, "cev": hand_cev, "times": hand_times}


class MacModel:
    """One port's MAC: grants a held request after a delay and takes the beats."""

    def __init__(self, port, keep_w, grant_delay=0, ready_rate=1.0):
        self.port = port
        self.keep_w = keep_w
        self.grant_delay = grant_delay
        self.ready_rate = ready_rate
        self.frames = []
        self.req_since = None
        self.streaming = None
        self.grant_now = 0
        self.ready_now = 1
        self.req_prev = 0
        self.ended_cycle = None
        self.enabled = True

    def step(self, cycle, req, tvalid, tdata, tkeep, tlast):
        """Called with the settled values of one cycle; returns gnt and tready for it."""
        tready = int(random.random() < self.ready_rate)
        if self.grant_now:
            assert not req, f"port {self.port}: pfc_req still high the cycle after the grant"
            assert tvalid, f"port {self.port}: no beat in the cycle after the grant"
            self.grant_now = 0
        if req and self.streaming is not None:
            raise AssertionError(f"port {self.port}: pfc_req high while a frame streams")
        if self.req_prev and not req and self.streaming is None:
            raise AssertionError(f"port {self.port}: pfc_req fell without a grant")
        if req and not self.req_prev:
            if self.ended_cycle is not None:
                assert cycle > self.ended_cycle, "pfc_req rose before tlast was taken"
            self.req_since = cycle
        self.req_prev = req

        if self.streaming is not None:
            assert tvalid, f"port {self.port}: tvalid dropped inside a frame"
            if tready:
                frame = self.streaming
                keep = tkeep
                count = 0
                while keep & 1:
                    count += 1
                    keep >>= 1
                assert keep == 0, f"port {self.port}: tkeep not contiguous"
                last_beat = len(frame.data) + count >= FRAME_BYTES
                expected = min(self.keep_w, FRAME_BYTES - len(frame.data))
                assert count == expected, f"port {self.port}: tkeep holds {count} bytes, expected {expected}"
                assert bool(tlast) == last_beat, f"port {self.port}: tlast {tlast} on beat {frame.beats}"
                frame.data += tdata.to_bytes(self.keep_w, "little")[:count]
                frame.beats += 1
                if tlast:
                    frame.end_cycle = cycle
                    self.frames.append(frame)
                    self.streaming = None
                    self.ended_cycle = cycle
        else:
            assert not tvalid, f"port {self.port}: tvalid without a grant"

        grant = 0
        if req and self.streaming is None and self.enabled:
            if cycle - self.req_since >= self.grant_delay:
                grant = 1
                self.streaming = PfcFrame(self.port, self.req_since, cycle)
                self.grant_now = 1
        return grant, tready


class PfcBench:
    def __init__(self, dut):
        self.dut = dut
        self.num_ports = int(dut.NUM_PORTS.value)
        self.mac_w = int(dut.MAC_W.value)
        self.keep_w = self.mac_w // 8
        self.nq = self.num_ports * PRIOS
        self.cycle = 0
        self.occ = [0] * self.nq
        self.hdrm_nz = [0] * self.nq
        self.pending = [0] * self.nq
        self.floor = [0] * self.nq
        self.xoff = [0x7FFF] * self.nq
        self.xon = [0] * self.nq
        self.lossless = [0] * self.num_ports
        self.mac_addr = [0x02_00_00_00_10_00 + p for p in range(self.num_ports)]
        self.quanta = [0xFFFF] * self.num_ports
        self.refresh = [50000] * self.num_ports
        self.macs = [MacModel(p, self.keep_w) for p in range(self.num_ports)]
        self.storm_cycles = []
        self.ev_xoff = [0] * self.num_ports
        self.ev_xon = [0] * self.num_ports
        self.xoff_trace = []
        self.req_trace = []
        self.busy_trace = []
        self.tick_period = 0

    async def start(self):
        dut = self.dut
        dut.scan_en.value = 0
        dut.ad_enq_valid.value = 0
        dut.ad_enq_qid.value = 0
        dut.ad_enq_hdrm.value = 0
        dut.ad_pp_pending.value = 0
        dut.lk_rel0_valid.value = 0
        dut.lk_rel0_qid.value = 0
        dut.cs_wd_time.value = 0
        dut.cs_tick.value = 0
        dut.pfc_gnt.value = 0
        dut.pfc_tready.value = (1 << self.num_ports) - 1
        self.apply_config()
        await fall_reset(dut.clk, dut.rst_n)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait(2)

    def apply_config(self):
        dut = self.dut
        dut.ad_pp_occ.value = pack(self.occ, CNT_W)
        dut.ad_pp_hdrm_nz.value = pack(self.hdrm_nz, 1)
        dut.cs_floor.value = pack(self.floor, CNT_W)
        dut.cs_xoff.value = pack(self.xoff, CNT_W)
        dut.cs_xon.value = pack(self.xon, CNT_W)
        dut.cs_lossless_mask.value = pack(self.lossless, PRIOS)
        dut.cs_mac_addr.value = pack(self.mac_addr, 48)
        dut.cs_pause_quanta.value = pack(self.quanta, 16)
        dut.cs_refresh.value = pack(self.refresh, REFRESH_W)

    async def run(self):
        """Samples every cycle, plays the MACs and the microsecond tick."""
        dut = self.dut
        tick_count = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            req = int(dut.pfc_req.value)
            tvalid = int(dut.pfc_tvalid.value)
            tlast = int(dut.pfc_tlast.value)
            tdata = int(dut.pfc_tdata.value)
            tkeep = int(dut.pfc_tkeep.value)
            ev = int(dut.pf_ev.value)
            self.xoff_trace.append(int(dut.pf_xoff.value))
            self.req_trace.append(req)
            self.busy_trace.append(int(dut.pf_busy.value))
            if int(dut.pf_ev_storm.value):
                self.storm_cycles.append(self.cycle)
            grants = 0
            readies = 0
            for p, mac in enumerate(self.macs):
                if (ev >> (2 * p)) & 1:
                    self.ev_xoff[p] += 1
                if (ev >> (2 * p + 1)) & 1:
                    self.ev_xon[p] += 1
                grant, ready = mac.step(
                    self.cycle,
                    (req >> p) & 1,
                    (tvalid >> p) & 1,
                    (tdata >> (p * self.mac_w)) & ((1 << self.mac_w) - 1),
                    (tkeep >> (p * self.keep_w)) & ((1 << self.keep_w) - 1),
                    (tlast >> p) & 1,
                )
                grants |= grant << p
                readies |= ready << p
            await FallingEdge(dut.clk)
            dut.pfc_gnt.value = grants
            dut.pfc_tready.value = readies
            tick = 0
            if self.tick_period:
                tick_count += 1
                if tick_count >= self.tick_period:
                    tick_count = 0
                    tick = 1
            dut.cs_tick.value = tick

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def until(self, cycle):
        """Returns in the second half of the given cycle, where inputs for it are driven."""
        await FallingEdge(self.dut.clk)
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk)

    async def enqueue(self, qid, occ, hdrm=False, at=None):
        """One admitted packet: the new occupancy is visible in the cycle of ad_enq_valid.

        As from the admission unit, ad_pp_pending flags the queue in the cycle
        of the decision, the one before ad_enq_valid.
        """
        dut = self.dut
        await self.until(at - 1 if at is not None else 0)
        dut.ad_pp_pending.value = pack(self.pending, 1) | (1 << qid)
        await FallingEdge(dut.clk)
        dut.ad_pp_pending.value = pack(self.pending, 1)
        self.occ[qid] = occ
        if hdrm:
            self.hdrm_nz[qid] = 1
        dut.ad_pp_occ.value = pack(self.occ, CNT_W)
        dut.ad_pp_hdrm_nz.value = pack(self.hdrm_nz, 1)
        dut.ad_enq_valid.value = 1
        dut.ad_enq_qid.value = qid
        dut.ad_enq_hdrm.value = int(hdrm)
        cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.ad_enq_valid.value = 0
        dut.ad_enq_hdrm.value = 0
        return cycle

    async def set_occ(self, qid, occ, hdrm_nz=None):
        await FallingEdge(self.dut.clk)
        self.occ[qid] = occ
        if hdrm_nz is not None:
            self.hdrm_nz[qid] = hdrm_nz
        self.dut.ad_pp_occ.value = pack(self.occ, CNT_W)
        self.dut.ad_pp_hdrm_nz.value = pack(self.hdrm_nz, 1)

    async def set_pending(self, qids):
        """Flags the queues as deciding a frame from this cycle on; returns the cycle."""
        await FallingEdge(self.dut.clk)
        self.pending = [int(qid in qids) for qid in range(self.nq)]
        self.dut.ad_pp_pending.value = pack(self.pending, 1)
        return self.cycle

    async def release(self, qid):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.lk_rel0_valid.value = 1
        dut.lk_rel0_qid.value = qid
        cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.lk_rel0_valid.value = 0
        return cycle

    async def configure(self):
        await FallingEdge(self.dut.clk)
        self.apply_config()

    def xoff_now(self, qid):
        return (int(self.dut.pf_xoff.value) >> qid) & 1

    def frames(self, port):
        return self.macs[port].frames
