"""Testbench for the cell buffer: cell bus driver, a free-list stand-in for the
queue link, a read walker and a scoreboard that checks every write, read and
returned cell against a Python model of the banks."""

import random
import re
from collections import deque
from dataclasses import dataclass
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include"


def load_params(*names):
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in names:
        for match in pattern.finditer((INCLUDE / name).read_text()):
            text = match.group(2).strip()
            hexa = re.fullmatch(r"\d+'h([0-9a-fA-F_]+)", text)
            deci = re.fullmatch(r"(?:\d+'d)?(\d+)", text)
            if hexa:
                values[match.group(1)] = int(hexa.group(1).replace("_", ""), 16)
            elif deci:
                values[match.group(1)] = int(deci.group(1))
    return values


P = load_params("kp_params.vh", "kp_cell.vh", "kp_records.vh")
BANKS = P["KP_BANKS"]
ROWS = P["KP_ROWS"]
ROW_W = P["KP_ROW_W"]
CELL_W = P["KP_CELL_W"]
LANES = P["KP_ECC_LANES"]
LANE_W = CELL_W // LANES
CODE_W = P["KP_BANK_WORD_W"] // LANES
RS_W = P["KP_RS_W"]
RL_W = P["KP_RL_W"]
READ_LATENCY = 4
FIFO_DEPTH = 16
FIFO_PRESSURE = 8
WAKE_CYCLES = 4


# reference hsiao (72,64) code from its column rule, written from the code's
# definition and independent of the RTL
def _columns():
    weight3 = [v for v in range(256) if bin(v).count("1") == 3]
    weight5 = [((0x1F << turn) | (0x1F >> (8 - turn))) & 0xFF for turn in range(8)]
    return weight3 + weight5


COLUMNS = _columns()


def lane_check(data):
    check = 0
    for bit, column in enumerate(COLUMNS):
        if (data >> bit) & 1:
            check ^= column
    return check


def encode_cell(data):
    word = 0
    for lane in range(LANES):
        value = (data >> (lane * LANE_W)) & ((1 << LANE_W) - 1)
        code = (lane_check(value) << LANE_W) | value
        word |= code << (lane * CODE_W)
    return word


@dataclass
class Cell:
    data: int
    port: int = 0
    first: int = 1
    last: int = 1
    nbytes: int = 64
    err: int = 0
    seq: int = 0


@dataclass
class Read:
    cell: int
    side: int
    rl: int
    data: int = 0
    expect_uncorr: bool = False
    taken: int = -1


@dataclass
class Config:
    sleep_en: int = 0
    sleep_idle: int = 0
    tick_period: int = 8
    avail_gap: bool = False
    cycle_limit: int = 200000


class LinkStandIn:
    """Free lists as the queue link keeps them: a pop in the write cycle and a
    push in the bank read cycle, with registered outputs."""

    def __init__(self, rng):
        self.free = [deque(range(ROWS)) for _ in range(BANKS)]
        self.popped = [False] * BANKS
        self.rng = rng

    def shuffle(self):
        for bank in range(BANKS):
            rows = list(self.free[bank])
            self.rng.shuffle(rows)
            self.free[bank] = deque(rows)

    def take_all(self, bank):
        taken = list(self.free[bank])
        self.free[bank].clear()
        return taken

    def live(self, bank):
        return len(self.free[bank]) < ROWS

    def used(self):
        return sum(ROWS - len(free) for free in self.free)


class BufBench:
    def __init__(self, dut, cfg=None, seed=1):
        self.dut = dut
        self.cfg = cfg or Config()
        self.rng = random.Random(seed)
        self.num_ports = int(dut.NUM_PORTS.value)
        self.link = LinkStandIn(self.rng)
        self.port_rej = [0] * self.num_ports
        self.avail_mask = (1 << BANKS) - 1
        self.cycle = 0
        self.tx = deque()
        self.ig_busy_extra = 0
        self.sent = deque()
        self.seq = 0
        self.stored = {}
        self.written = deque()
        self.reads = deque()
        self.pending = None
        self.pending_waited = False
        self.inflight = deque()
        self.landing = deque()
        self.delivered = []
        self.writes = []
        self.drops = []
        self.fires = []
        self.conflicts = 0
        self.corr_events = 0
        self.uncorr_events = 0
        self.fifo_peak = 0
        self.sleep_trace = []
        self.driven_avail = 0
        self.driven_rd = None
        self.driven_rej = [0] * self.num_ports
        self.errors = []

    # setup
    async def start(self):
        dut = self.dut
        dut.scan_en.value = 0
        dut.ig_cell_valid.value = 0
        dut.ig_cell_data.value = 0
        dut.ig_cell_port.value = 0
        dut.ig_cell_first.value = 0
        dut.ig_cell_last.value = 0
        dut.ig_cell_bytes.value = 0
        dut.ig_cell_err.value = 0
        dut.ig_busy.value = 0
        dut.lk_port_rej.value = 0
        dut.lk_fl_avail.value = 0
        dut.lk_fl_head.value = 0
        dut.lk_bank_free_nz.value = 0
        dut.lk_bank_live.value = 0
        dut.lk_rd_valid.value = 0
        dut.lk_rd_cell.value = 0
        dut.lk_rd_side.value = 0
        dut.lk_rd_rl.value = 0
        dut.cs_sleep_en.value = self.cfg.sleep_en
        dut.cs_sleep_idle.value = self.cfg.sleep_idle
        dut.cs_tick.value = 0
        await fall_reset(dut.clk, dut.rst_n)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.drive()

    # cell bus
    def send(self, cell):
        cell.seq = self.seq
        self.seq += 1
        self.tx.append(cell)

    def random_cell(self, port=None, first=1, last=1):
        nbytes = 64 if not last else self.rng.randint(1, 64)
        return Cell(
            data=self.rng.getrandbits(CELL_W),
            port=self.rng.randrange(self.num_ports) if port is None else port,
            first=first,
            last=last,
            nbytes=nbytes,
            err=self.rng.getrandbits(3) if last else 0,
        )

    # read walker
    def read(self, cell_index):
        data = self.stored.pop(cell_index)
        self.reads.append(
            Read(cell=cell_index, side=self.rng.getrandbits(RS_W), rl=self.rng.getrandbits(RL_W), data=data)
        )

    def read_any(self):
        position = self.rng.randrange(len(self.written))
        self.written.rotate(-position)
        self.read(self.written.popleft())
        self.written.rotate(position)

    def read_oldest(self, count=None):
        count = len(self.written) if count is None else min(count, len(self.written))
        for _ in range(count):
            self.read(self.written.popleft())

    # registered outputs of the stand-ins, driven just after the clock edge
    def drive(self):
        dut = self.dut
        link = self.link
        avail = 0
        head = 0
        free_nz = 0
        live = 0
        for bank in range(BANKS):
            if link.free[bank]:
                free_nz |= 1 << bank
                head |= link.free[bank][0] << (bank * ROW_W)
                if (self.avail_mask >> bank) & 1 and not (self.cfg.avail_gap and link.popped[bank]):
                    avail |= 1 << bank
            if link.live(bank):
                live |= 1 << bank
        self.driven_avail = avail
        self.driven_head = head
        self.driven_free_nz = free_nz
        dut.lk_fl_avail.value = avail
        dut.lk_fl_head.value = head
        dut.lk_bank_free_nz.value = free_nz
        dut.lk_bank_live.value = live
        rej = 0
        for port in range(self.num_ports):
            rej |= self.port_rej[port] << port
        dut.lk_port_rej.value = rej
        self.driven_rej = list(self.port_rej)

        if self.tx:
            cell = self.tx.popleft()
            dut.ig_cell_valid.value = 1
            dut.ig_cell_data.value = cell.data
            dut.ig_cell_port.value = cell.port
            dut.ig_cell_first.value = cell.first
            dut.ig_cell_last.value = cell.last
            dut.ig_cell_bytes.value = cell.nbytes
            dut.ig_cell_err.value = cell.err
            self.sent.append(cell)
        else:
            dut.ig_cell_valid.value = 0
        busy = 1 if (self.tx or self.ig_busy_extra > 0) else 0
        dut.ig_busy.value = ((1 << self.num_ports) - 1) if busy else 0
        if self.ig_busy_extra > 0:
            self.ig_busy_extra -= 1

        if self.reads:
            request = self.reads[0]
            dut.lk_rd_valid.value = 1
            dut.lk_rd_cell.value = request.cell
            dut.lk_rd_side.value = request.side
            dut.lk_rd_rl.value = request.rl
            self.driven_rd = request
        else:
            dut.lk_rd_valid.value = 0
            self.driven_rd = None

        tick = self.cfg.tick_period and (self.cycle % self.cfg.tick_period == 0)
        dut.cs_tick.value = 1 if tick else 0

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    # one cycle: outputs are sampled mid-cycle, the model moves at the edge
    def sample(self):
        dut = self.dut
        link = self.link
        awake = int(dut.bf_bank_awake.value)
        sleep = int(dut.bf_bank_sleep.value)
        fire = int(dut.bf_rd_fire.value)
        fire_cell = int(dut.bf_rd_cell.value) if fire else None
        fire_bank = fire_cell >> ROW_W if fire else None
        wr_valid = int(dut.bf_wr_valid.value)
        wr_write = int(dut.bf_wr_write.value)
        wr_nofree = int(dut.bf_wr_nofree.value)
        ready = int(dut.bf_rd_ready.value)
        self.sleep_trace.append((self.cycle, sleep, awake, link.used()))
        fifo_count = int(dut.u_wr.bf_fifo_count.value)
        self.fifo_peak = max(self.fifo_peak, fifo_count)

        # a write reaches its bank in the cycle after the choice, through the
        # access stage, so its row holds the code word from the cycle after that
        while self.landing and self.landing[0][0] < self.cycle - 1:
            _, index, code = self.landing.popleft()
            if int(self.ram_row(index).value) != code:
                self.fail(f"bank row of cell {index:#x} does not hold its code word after the access cycle")

        # the read performed this cycle
        if fire:
            if self.pending is None:
                self.fail("bank read with no request")
            else:
                request = self.pending
                if fire_cell != request.cell:
                    self.fail(f"bank read of {fire_cell:#x}, expected {request.cell:#x}")
                if int(dut.bf_rd_rl.value) != request.rl:
                    self.fail("read release tag differs")
                delay = self.cycle - request.taken
                if delay < 1:
                    self.fail(f"bank read {delay} cycles after the request")
                self.fires.append((self.cycle, request.cell, delay))
                self.inflight.append((self.cycle, request))
                self.pending = None
                self.pending_waited = False
        elif self.pending is not None:
            if self.pending_waited and fifo_count < FIFO_PRESSURE:
                self.fail("read waited twice with the fifo under half full")
            if not (wr_write and (int(dut.bf_wr_cell.value) >> ROW_W) == self.pending.cell >> ROW_W):
                self.fail("read delayed without a write into its bank")
            self.pending_waited = True
            self.conflicts += 1

        # the write stage result
        pops = [False] * BANKS
        if wr_valid:
            if not self.sent:
                self.fail("write result with no cell sent")
                return
            cell = self.sent.popleft()
            got = (
                int(dut.bf_wr_port.value),
                int(dut.bf_wr_first.value),
                int(dut.bf_wr_last.value),
                int(dut.bf_wr_bytes.value),
                int(dut.bf_wr_err.value),
            )
            want = (cell.port, cell.first, cell.last, cell.nbytes, cell.err)
            if got != want:
                self.fail(f"write sideband {got}, expected {want}")
            rejected = self.driven_rej[cell.port]
            if wr_write:
                index = int(dut.bf_wr_cell.value)
                bank = index >> ROW_W
                row = index & ((1 << ROW_W) - 1)
                if rejected:
                    self.fail("rejected port's cell written")
                if not ((self.driven_avail >> bank) & 1) or not link.free[bank] or link.free[bank][0] != row:
                    self.fail(f"write to bank {bank} row {row} not at an available head")
                if not (awake >> bank) & 1:
                    self.fail(f"write to bank {bank} that is not awake")
                cand = self.driven_avail & awake
                read_bank = fire_bank
                conflict = (not fire) and self.pending is not None and (self.pending.cell >> ROW_W) == bank
                if conflict:
                    others = cand & ~(1 << bank)
                    if others:
                        self.fail(f"write took the read bank {bank} while {others:#x} was usable")
                else:
                    mask = cand & ~((1 << read_bank) if read_bank is not None else 0)
                    lowest = (mask & -mask).bit_length() - 1
                    if bank != lowest:
                        self.fail(f"write to bank {bank}, lowest usable is {lowest} (usable {mask:#x})")
                link.free[bank].popleft()
                pops[bank] = True
                if index in self.stored:
                    self.fail(f"cell {index:#x} written twice")
                self.stored[index] = cell.data
                self.written.append(index)
                self.writes.append((self.cycle, index, cell.seq))
                if int(dut.u_wr.bf_ws_code_q.value) != encode_cell(cell.data):
                    self.fail("stored code word differs from the reference encoding")
                self.landing.append((self.cycle, index, encode_cell(cell.data)))
            else:
                free_nz = any(link.free[bank] for bank in range(BANKS))
                if rejected:
                    if wr_nofree:
                        self.fail("rejected cell flagged as no free cell")
                elif wr_nofree:
                    if free_nz:
                        self.fail("no-free drop while a bank has free cells")
                else:
                    self.fail("cell dropped without a reason")
                self.drops.append((self.cycle, cell.seq, "nofree" if wr_nofree else "rej"))
        elif wr_write or wr_nofree:
            self.fail("write outcome without bf_wr_valid")

        # push after the read, which the link does in the read cycle
        if fire:
            link.free[fire_bank].append(fire_cell & ((1 << ROW_W) - 1))
        link.popped = pops

        # request taken into the stage
        if self.driven_rd is not None and ready:
            if self.pending is not None:
                self.fail("request taken while the stage holds one")
            request = self.reads.popleft()
            request.taken = self.cycle
            self.pending = request

        # returned data
        out_valid = int(dut.bf_out_valid.value)
        if int(dut.bf_ev_ecc_corr.value):
            self.corr_events += 1
        if int(dut.bf_ev_ecc_uncorr.value):
            self.uncorr_events += 1
        if out_valid:
            if not self.inflight:
                self.fail("read data with no read performed")
            else:
                fired, request = self.inflight.popleft()
                if self.cycle - fired != READ_LATENCY:
                    self.fail(f"read data {self.cycle - fired} cycles after the bank read")
                data = int(dut.bf_out_data.value)
                side = int(dut.bf_out_side.value)
                err = int(dut.bf_out_ecc_err.value)
                if side != request.side:
                    self.fail("read sideband differs")
                if err != int(request.expect_uncorr):
                    self.fail(f"ecc flag {err}, expected {int(request.expect_uncorr)}")
                if not request.expect_uncorr and data != request.data:
                    self.fail(f"read data of {request.cell:#x} differs")
                self.delivered.append((self.cycle, request.cell, data, err))

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.cycle > self.cfg.cycle_limit:
                raise AssertionError(f"cycle watchdog expired at {self.cycle}")
            self.drive()
            if self.errors:
                raise AssertionError("\n".join(self.errors[:10]))

    def idle(self):
        return (
            not self.tx
            and not self.sent
            and not self.reads
            and self.pending is None
            and not self.inflight
            and int(self.dut.bf_busy.value) == 0
        )

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.idle():
                await self.step(2)
                return
            await self.step()
        raise AssertionError("buffer did not drain")

    async def wait_sleep(self, mask, limit=5000):
        for _ in range(limit):
            if int(self.dut.bf_bank_sleep.value) == mask:
                return
            await self.step()
        raise AssertionError(f"banks did not reach sleep mask {mask:#x}")

    # fault injection into the behavioural RAM model
    def ram_row(self, index):
        bank = index >> ROW_W
        row = index & ((1 << ROW_W) - 1)
        return self.dut.g_bank[bank].u_ram.mem[row]

    def flip(self, index, bits):
        handle = self.ram_row(index)
        word = int(handle.value)
        for bit in bits:
            word ^= 1 << bit
        handle.value = word

    def check_done(self):
        if self.errors:
            raise AssertionError("\n".join(self.errors[:10]))
        assert not self.inflight and self.pending is None and not self.reads
