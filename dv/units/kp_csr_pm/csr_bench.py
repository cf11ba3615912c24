"""Clock, reset, register master and stand-ins for the units around the register block."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from csr_map import PRIOS
from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
RESP_OKAY = 0
RESP_SLVERR = 2
EVENT_INPUTS = ("ig_ev", "ic_ev", "ad_ev", "pf_ev", "ad_overrun_ev", "ig_pause_valid", "ig_ctrl_ev", "pr_ev_xoff",
                "ad_carve_ev")
PORT_EVENT_WIDTHS = {"ig_ev": 6, "ic_ev": 3, "ad_ev": 6, "pf_ev": 2, "ad_overrun_ev": 1, "ig_pause_valid": 1,
                     "ig_ctrl_ev": 1, "pr_ev_xoff": 8, "ad_carve_ev": 2}


class QpModel:
    """The QP pipeline's register port: ready after a delay, response some cycles later."""

    def __init__(self, ready_delay=3, response_delay=5):
        self.ready_delay = ready_delay
        self.response_delay = response_delay
        self.entries = {}
        self.requests = []
        self.waited = 0
        self.pending = None
        self.ready = 0
        self.rsp_valid = 0
        self.rsp_data = 0

    def step(self, req_valid, req_write, req_idx, req_data):
        """Settled values of one cycle in, the ready and response for the same cycle out."""
        self.rsp_valid = 0
        if self.pending is not None:
            self.pending[0] -= 1
            if self.pending[0] <= 0:
                self.rsp_valid = 1
                self.rsp_data = self.pending[1]
                self.pending = None
        self.ready = 0
        if req_valid and self.pending is None and not self.rsp_valid:
            self.waited += 1
            if self.waited > self.ready_delay:
                self.ready = 1
                self.waited = 0
                self.requests.append((req_write, req_idx, req_data))
                if req_write:
                    self.entries[req_idx] = req_data
                self.pending = [self.response_delay, self.entries.get(req_idx, 0)]


class CsrBench:
    def __init__(self, dut):
        self.dut = dut
        self.num_ports = int(dut.NUM_PORTS.value)
        self.nq = self.num_ports * PRIOS
        self.cycle = 0
        self.samples = {}
        self.watch = []
        self.qp = QpModel()
        self.tick_cycles = []
        self.irq_trace = []

    async def start(self):
        dut = self.dut
        dut.scan_en.value = 0
        for name in EVENT_INPUTS:
            getattr(dut, name).value = 0
        for name in ("ad_gev", "ad_drop_valid", "ad_drop_qid", "ad_drop_reason", "ad_int_lossless",
                     "pf_ev_storm", "sc_ev_host_pkt", "bf_ev_ecc_corr", "bf_ev_ecc_uncorr", "bf_wr_nofree",
                     "lk_int_parity", "ig_busy", "pa_busy", "ic_busy", "ad_busy", "bf_busy", "lk_busy",
                     "sc_busy", "pf_busy", "pr_busy", "pr_pause", "pr_stuck", "mac_rx_tvalid", "cr_tvalid", "qc_reg_ready", "qc_reg_rsp_valid",
                     "qc_reg_rsp_data", "s_axil_awprot", "s_axil_arprot"):
            getattr(dut, name).value = 0
        dut.lk_used_cells.value = 0
        dut.ad_charged.value = 0x1234
        dut.ad_shared_total.value = 0
        dut.ad_carve_port_used.value = 0
        dut.bf_bank_awake.value = 0x0F
        dut.lk_bank_live.value = 0x05
        dut.qc_init_done.value = 1
        dut.qreqn.value = 1
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        await fall_reset(dut.clk, dut.rst_n)
        self.clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps")
        self.clock.start()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        # the drop counters clear one entry a cycle after reset
        await self.wait(140)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            for name in self.watch:
                self.samples.setdefault(name, []).append(int(getattr(dut, name).value))
            if int(dut.cs_tick.value):
                self.tick_cycles.append(self.cycle)
            self.irq_trace.append(int(dut.irq.value))
            self.qp.step(int(dut.cs_qp_req_valid.value), int(dut.cs_qp_req_write.value),
                         int(dut.cs_qp_req_idx.value), int(dut.cs_qp_req_data.value))
            await FallingEdge(dut.clk)
            dut.qc_reg_ready.value = self.qp.ready
            dut.qc_reg_rsp_valid.value = self.qp.rsp_valid
            dut.qc_reg_rsp_data.value = self.qp.rsp_data if self.qp.rsp_valid else random.getrandbits(64)

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def read_ok(self, addr):
        value, resp = await self.read(addr)
        assert resp == RESP_OKAY, f"read {addr:#06x}: response {resp}"
        return value

    async def write(self, addr, value, length=4):
        resp = await self.axil.write(addr, (value & ((1 << (8 * length)) - 1)).to_bytes(length, "little"))
        return int(resp.resp)

    async def write_ok(self, addr, value, length=4):
        resp = await self.write(addr, value, length)
        assert resp == RESP_OKAY, f"write {addr:#06x}: response {resp}"

    async def read64(self, addr):
        low = await self.read_ok(addr)
        high = await self.read_ok(addr + 4)
        return (high << 32) | low

    async def pulse(self, name, value):
        """Drives an event vector for one cycle."""
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    def watch_reads(self):
        """Records the bench cycle of every read address accept and read data return.

        Returns the two lists, which grow while the test runs, and the watching task."""
        accepts = []
        returns = []
        dut = self.dut

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                    accepts.append(self.cycle)
                if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                    returns.append(self.cycle)

        return accepts, returns, cocotb.start_soon(watch())

    def output(self, name, lsb=0, width=32):
        return (int(getattr(self.dut, name).value) >> lsb) & ((1 << width) - 1)
