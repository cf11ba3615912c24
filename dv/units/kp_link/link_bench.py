"""Stand-ins for the cell bus, the buffer's write stage and read performer, admission,
the verdicts and the scheduler around the link unit, with the per-cycle checks."""

import heapq
import random
from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from link_model import CELL_BYTES, F, PRIOS, LinkModel, Packet
from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
BUF_FIFO_DEPTH = 16
WAKE_CYCLES = 4
DEQ_DONE_LATENCY = 3
DEPTH_MAX = F["KP_DEPTH_MAX"]


@dataclass
class Config:
    packets: int = 400
    max_cycles: int = 60000
    bus_rate: float = 0.9
    max_cells: int = 6
    admit_rate: float = 0.75
    good_rate: float = 0.85
    extra_charge: int = 3
    fixed_charge: int = 0
    dec_delay: tuple = (0, 14)
    vd_delay: tuple = (1, 8)
    deq_rate: float = 0.7
    same_queue: float = 0.6
    qprios: tuple = tuple(range(PRIOS))
    room_rate: float = 0.9
    read_delay_rate: float = 0.2
    write_stall_rate: float = 0.1
    unch_ready_rate: float = 0.7
    sleep: bool = False
    banks_used: int = 0
    min_frame: int = 64
    drain_cycles: int = 20000
    deq_start: int = 0
    carve_rate: float = 0.0
    seed: int = 1


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class LinkBench:
    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(cfg.seed)
        self.num_ports = len(dut.lk_port_rej)
        self.banks = len(dut.lk_fl_avail)
        self.row_w = len(dut.lk_fl_head) // self.banks
        self.rows = 1 << self.row_w
        self.nq = self.num_ports * PRIOS
        self.model = LinkModel(self.num_ports, self.banks, self.rows)
        self.cycle = 0
        self.last_rollback_free = -2
        # cell bus and the buffer's elastic fifo
        self.to_send = [deque() for _ in range(self.num_ports)]
        self.sending = [None] * self.num_ports
        self.sent_index = [0] * self.num_ports
        self.fifo = deque()
        self.generated = 0
        # admission and verdict events
        self.dec_heap = []
        self.vd_heap = []
        self.event_seq = 0
        self.last_dec = [-1] * self.num_ports
        self.last_vd = [-1] * self.num_ports
        # read performer
        self.rq = None
        self.rq_delayed = False
        # scheduler and walker expectations
        self.last_qid = 0
        self.deq_pending = deque()
        self.expected_reads = deque()
        self.first_reads = []
        # surplus releases against first reads
        self.last_resolved = None
        self.surplus_gaps = []
        self.deq_after_resolve = []
        # bank sleep
        self.sleep = [0] * self.banks
        self.wake_count = [WAKE_CYCLES] * self.banks
        if cfg.banks_used:
            for bank in range(cfg.banks_used, self.banks):
                self.sleep[bank] = 1
        # coverage
        self.cover = dict(
            commit_deq_same_queue=0,
            link_write_walker_read_same_bank=0,
            free_push_pop_same_bank=0,
            two_pushes_same_bank=0,
            decision_before_first_write=0,
            reject_mid_packet=0,
            nofree=0,
            read_delayed=0,
            walker_link_forwarded=0,
            rollback_free_every_cycle=0,
            link_buffer_full=0,
            sleeps=0,
            reads=0,
            desc_from_tail=0,
            desc_from_write_reg=0,
            desc_from_dram_buffer=0,
            desc_from_ram=0,
            surplus_first_read=0,
            carve_read_release=0,
            carve_surplus=0,
            carve_failed_release=0,
            carve_failed_qpchg=0,
        )

    # setup
    async def start(self):
        d = self.dut
        for name in ("bf_wr_valid", "bf_wr_write", "bf_wr_cell", "bf_wr_port", "bf_wr_first",
                     "bf_wr_last", "bf_wr_bytes", "bf_wr_err", "bf_wr_nofree", "bf_bank_sleep",
                     "ad_dec_valid", "ad_dec_data", "ic_vd_valid", "ic_vd_data", "sc_deq_valid",
                     "sc_deq_qid", "sc_deq_pick", "sc_rd_room", "bf_rd_ready", "bf_rd_fire", "bf_rd_cell",
                     "bf_rd_rl", "qc_unch_ready"):
            getattr(d, name).value = 0
        d.bf_bank_awake.value = self.awake_mask()
        d.bf_bank_sleep.value = sum(s << b for b, s in enumerate(self.sleep))
        d.scan_en.value = 0
        await fall_reset(d.clk, d.rst_n)
        Clock(d.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await ClockCycles(d.clk, 3)
        d.rst_n.value = 1
        await RisingEdge(d.clk)

    # traffic
    def new_packet(self, port, seq):
        cfg, rng = self.cfg, self.rng
        ncells = rng.randint(1, cfg.max_cells)
        low = max(cfg.min_frame, (ncells - 1) * CELL_BYTES + 1)
        length = rng.randint(low, ncells * CELL_BYTES)
        admit = rng.random() < cfg.admit_rate
        good = rng.random() < cfg.good_rate
        charge = ncells + rng.randint(0, cfg.extra_charge) if good else rng.randint(1, ncells + 2)
        if cfg.fixed_charge:
            charge = cfg.fixed_charge
        pkt = Packet(port=port, seq=seq, length=length, admit=admit,
                     qprio=rng.choice(cfg.qprios), aprio=rng.randrange(PRIOS),
                     charge=min(charge, 255), good=good)
        pkt.err = 0 if good or rng.random() < 0.5 else 1
        pkt.roce = rng.randint(0, 1)
        pkt.qpn = rng.getrandbits(24)
        pkt.gen = rng.getrandbits(4)
        pkt.opcode = rng.getrandbits(8)
        pkt.psn = rng.getrandbits(24)
        pkt.cein = rng.randint(0, 1)
        pkt.mark = rng.randint(0, 1)
        pkt.ipv = rng.randint(0, 2)
        pkt.l3off = rng.choice((14, 18, 22))
        pkt.qpchg = int(admit and pkt.roce and rng.random() < 0.7)
        pkt.enqd = rng.choice((0, DEPTH_MAX, rng.getrandbits(14), rng.getrandbits(14)))
        # a carved packet is an admitted READ response; QPCHG is left as drawn, so the
        # unit must hold back the uncharge of a failed one by the carved bit alone
        if cfg.carve_rate and admit and rng.random() < cfg.carve_rate:
            pkt.carve = 1
            pkt.roce = 1
            pkt.opcode = rng.randint(F["KP_BTH_READ_RSP_FIRST"], F["KP_BTH_READ_RSP_ONLY"])
            pkt.qpchg = int(rng.random() < 0.5)
        return pkt

    def bus_cell(self):
        """One cell onto the bus into the buffer's fifo, when the fifo has room."""
        cfg, rng = self.cfg, self.rng
        if len(self.fifo) >= BUF_FIFO_DEPTH or rng.random() >= cfg.bus_rate:
            return
        ports = [p for p in range(self.num_ports) if self.sending[p] is not None]
        if self.generated < cfg.packets:
            idle = [p for p in range(self.num_ports) if self.sending[p] is None]
            if idle and (not ports or rng.random() < 0.5):
                port = rng.choice(idle)
                pkt = self.new_packet(port, self.generated)
                self.generated += 1
                self.sending[port] = pkt
                self.sent_index[port] = 0
                self.model.ports[port].append(pkt)
                ports.append(port)
        if not ports:
            return
        port = rng.choice(ports)
        pkt = self.sending[port]
        index = self.sent_index[port]
        last = index == pkt.ncells - 1
        self.fifo.append((pkt, index))
        self.sent_index[port] += 1
        now = self.cycle
        if index == min(1, pkt.ncells - 1):
            when = max(now + rng.randint(*cfg.dec_delay), self.last_dec[port] + 1)
            self.last_dec[port] = when
            heapq.heappush(self.dec_heap, (when, self.event_seq, pkt))
            self.event_seq += 1
        if last:
            when = max(now + rng.randint(*cfg.vd_delay), self.last_vd[port] + 1)
            self.last_vd[port] = when
            heapq.heappush(self.vd_heap, (when, self.event_seq, pkt))
            self.event_seq += 1
            self.sending[port] = None

    # bank sleep: a bank without live cells may sleep, and wakes after a while
    def sleep_step(self, live):
        for bank in range(1, self.banks):
            if self.sleep[bank]:
                if self.rng.random() < 0.05:
                    self.sleep[bank] = 0
                    self.wake_count[bank] = 0
            elif not (live >> bank) & 1 and self.rng.random() < 0.01:
                self.sleep[bank] = 1
                self.cover["sleeps"] += 1
            elif self.wake_count[bank] < WAKE_CYCLES:
                self.wake_count[bank] += 1

    def awake_mask(self):
        mask = 0
        for bank in range(self.banks):
            if not self.sleep[bank] and self.wake_count[bank] >= WAKE_CYCLES:
                mask |= 1 << bank
        return mask

    # one clock cycle
    async def step(self, traffic=True):
        d, cfg, rng, model = self.dut, self.cfg, self.rng, self.model
        await RisingEdge(d.clk)
        await Timer(1, unit="ps")
        self.cycle += 1
        if traffic:
            self.bus_cell()

        port_rej = int(d.lk_port_rej.value)
        fl_avail = int(d.lk_fl_avail.value)
        fl_head = int(d.lk_fl_head.value)
        free_nz = int(d.lk_bank_free_nz.value)
        live = int(d.lk_bank_live.value)
        deq_ready = int(d.lk_deq_ready.value)
        nonempty = int(d.lk_q_nonempty.value)

        if cfg.sleep:
            self.sleep_step(live)
        awake = self.awake_mask()
        d.bf_bank_sleep.value = sum(s << b for b, s in enumerate(self.sleep))
        d.bf_bank_awake.value = awake

        # write stage
        read_bank = model.split(self.rq[0])[0] if self.rq is not None else None
        conflict = False
        write = None
        stall = rng.random() < cfg.write_stall_rate
        if self.fifo and not stall:
            pkt, index = self.fifo[0]
            cands = [b for b in range(self.banks) if (awake >> b) & 1 and (fl_avail >> b) & 1]
            others = [b for b in cands if b != read_bank]
            if (port_rej >> pkt.port) & 1:
                write = ("drop", None)
                if pkt.cells:
                    self.cover["reject_mid_packet"] += 1
            elif others:
                write = ("write", min(others))
            elif cands:
                write = ("write", read_bank)
                conflict = True
            elif free_nz == 0:
                write = ("nofree", None)
        if write is not None:
            pkt, index = self.fifo.popleft()
            kind, bank = write
            cell = model.cell_index(bank, bits(fl_head, bank * self.row_w, self.row_w)) if bank is not None else 0
            d.bf_wr_valid.value = 1
            d.bf_wr_write.value = int(kind == "write")
            d.bf_wr_nofree.value = int(kind == "nofree")
            d.bf_wr_cell.value = cell
            d.bf_wr_port.value = pkt.port
            d.bf_wr_first.value = int(index == 0)
            d.bf_wr_last.value = int(index == pkt.ncells - 1)
            d.bf_wr_bytes.value = pkt.cell_bytes(index)
            d.bf_wr_err.value = pkt.err if index == pkt.ncells - 1 else 0
        else:
            d.bf_wr_valid.value = 0
            d.bf_wr_write.value = 0
            d.bf_wr_nofree.value = 0

        # read performer: a pending read waits for a write conflict or at random
        fire = False
        if self.rq is not None:
            delay = conflict or (not self.rq_delayed and rng.random() < cfg.read_delay_rate)
            fire = not delay
            if delay:
                self.cover["read_delayed"] += 1
        rd_ready = self.rq is None or fire
        d.bf_rd_ready.value = int(rd_ready)
        d.bf_rd_fire.value = int(fire)
        d.bf_rd_cell.value = self.rq[0] if fire else 0
        d.bf_rd_rl.value = self.rq[1] if fire else 0
        d.sc_rd_room.value = int(rng.random() < cfg.room_rate)

        # scheduler
        deq = None
        if deq_ready and nonempty and self.cycle >= cfg.deq_start and rng.random() < cfg.deq_rate:
            if (nonempty >> self.last_qid) & 1 and rng.random() < cfg.same_queue:
                deq = self.last_qid
            else:
                deq = rng.choice([q for q in range(self.nq) if (nonempty >> q) & 1])
            self.last_qid = deq
        d.sc_deq_valid.value = int(deq is not None)
        d.sc_deq_qid.value = deq if deq is not None else 0
        d.sc_deq_pick.value = (1 << deq) if deq is not None else 0

        # decisions and verdicts, one of each a cycle at most
        dec = None
        if self.dec_heap and self.dec_heap[0][0] <= self.cycle:
            dec = heapq.heappop(self.dec_heap)[2]
        d.ad_dec_valid.value = int(dec is not None)
        d.ad_dec_data.value = dec.dec_word() if dec else 0
        vd = None
        if self.vd_heap and self.vd_heap[0][0] <= self.cycle:
            vd = heapq.heappop(self.vd_heap)[2]
        d.ic_vd_valid.value = int(vd is not None)
        d.ic_vd_data.value = vd.vd_word() if vd else 0
        unch_ready = rng.random() < cfg.unch_ready_rate
        d.qc_unch_ready.value = int(unch_ready)

        # sample the cycle just before the edge
        await FallingEdge(d.clk)
        self.check_counters()
        rd_valid = int(d.lk_rd_valid.value)
        taken = rd_valid and rd_ready

        # write stage outcome
        wr_bank = None
        if write is not None:
            kind, bank = write
            pkt.consumed += 1
            if kind == "write":
                cell = model.cell_index(bank, bits(fl_head, bank * self.row_w, self.row_w))
                if pkt.dec_cycle is not None and not pkt.admit:
                    raise AssertionError(f"cell of packet {pkt.seq} written after its reject decision")
                if index == 0 and pkt.dec_cycle is not None:
                    self.cover["decision_before_first_write"] += 1
                model.allocate(pkt, cell)
                wr_bank = bank
            else:
                if kind == "nofree":
                    pkt.nofree = True
                    self.cover["nofree"] += 1
                if kind == "drop" and pkt.dec_cycle is None and not pkt.nofree:
                    raise AssertionError(f"cell of packet {pkt.seq} dropped with no reject or failure")
                pkt.dropped += 1
            if index == pkt.ncells - 1:
                pkt.done_cycle = self.cycle

        # releases on read
        pushes = {}
        assert int(d.lk_rel0_valid.value) == int(fire), "lk_rel0 does not follow bf_rd_fire"
        if fire:
            freed = model.free(self.rq[0], by_rollback=False)
            if self.rq[0] == freed.cells[0]:
                self.first_fire(freed)
            qid = int(d.lk_rel0_qid.value)
            assert qid == freed.rel_qid, f"lk_rel0_qid {qid} expected {freed.rel_qid}"
            carve = int(d.lk_rel0_carve.value)
            assert carve == freed.carve, f"lk_rel0_carve {carve} for packet {freed.seq}, carved {freed.carve}"
            if carve:
                self.cover["carve_read_release"] += 1
            model.rel0_seen[qid] += 1
            bank = model.split(self.rq[0])[0]
            pushes[bank] = pushes.get(bank, 0) + 1
        if int(d.rb_free_valid.value):
            if self.last_rollback_free == self.cycle - 1:
                self.cover["rollback_free_every_cycle"] += 1
            self.last_rollback_free = self.cycle
            cell = int(d.rb_free_cell.value)
            model.free(cell, by_rollback=True)
            bank = model.split(cell)[0]
            pushes[bank] = pushes.get(bank, 0) + 1
        if wr_bank is not None and wr_bank in pushes:
            self.cover["free_push_pop_same_bank"] += 1
        if any(count > 1 for count in pushes.values()):
            self.cover["two_pushes_same_bank"] += 1
        if int(d.lk_rel1_valid.value):
            # a true-up or a rollback's charge is released in one operation
            op = (int(d.lk_rel1_qid.value), int(d.lk_rel1_cells.value), int(d.lk_rel1_carve.value))
            assert op in model.rel_ops_expected, f"unexpected counted release {op}"
            model.rel_ops_expected.remove(op)
            model.rel1_seen[op[0]] += op[1]
        self.check_counted_release()
        if int(d.lk_unch_valid.value) and unch_ready:
            word = int(d.lk_unch_data.value)
            match = [item for item in model.unch_expected if model.unch_word(item) == word]
            assert match, f"unexpected uncharge {word:#x}"
            model.unch_expected.remove(match[0])

        # collisions worth counting
        if int(d.u_queue.cm_valid.value) and int(d.u_queue.cm_tail_leaves.value):
            self.cover["commit_deq_same_queue"] += 1
        if int(d.link_wr.value):
            link_bank = model.split(int(d.link_prev.value))[0]
            if (int(d.wk_link_en.value) >> link_bank) & 1:
                self.cover["link_write_walker_read_same_bank"] += 1
        for bank in range(self.banks):
            lram = d.g_bank[bank].u_lram
            if int(lram.lr_walk_en.value) and int(lram.walk_hit.value):
                self.cover["walker_link_forwarded"] += 1
            if int(lram.lr_full.value):
                self.cover["link_buffer_full"] += 1

        # walker reads
        if taken:
            cell = int(d.lk_rd_cell.value)
            side = int(d.lk_rd_side.value)
            rl = int(d.lk_rd_rl.value)
            assert self.expected_reads, f"read of cell {cell:#x} with no packet dequeued"
            exp_cell, exp_side, exp_rl, owner = self.expected_reads.popleft()
            assert cell == exp_cell, f"read cell {cell:#x} expected {exp_cell:#x} (packet {owner.seq})"
            assert side == exp_side, f"read side {side:#x} expected {exp_side:#x} (packet {owner.seq})"
            assert rl == exp_rl, f"read tag {rl:#x} expected {exp_rl:#x}"
            self.cover["reads"] += 1
            if exp_side & 1:
                self.first_reads.append(self.cycle)
        if fire or taken:
            self.rq_delayed = False
        elif self.rq is not None:
            self.rq_delayed = True
        if taken:
            self.rq = (int(d.lk_rd_cell.value), int(d.lk_rd_rl.value))
        elif fire:
            self.rq = None

        # dequeue and its report
        if int(d.lk_deq_done.value):
            assert self.deq_pending, "lk_deq_done with no request"
            pkt, when = self.deq_pending.popleft()
            assert self.cycle - when <= DEQ_DONE_LATENCY, "lk_deq_done late"
            assert int(d.lk_deq_qid.value) == pkt.qid, "lk_deq_qid mismatch"
            assert int(d.lk_deq_len.value) == pkt.length - 4, "lk_deq_len mismatch"
        if deq is not None:
            queue = model.queues[deq]
            assert queue, f"dequeue of queue {deq} that holds no committed packet in the model"
            pkt = queue.popleft()
            self.deq_pending.append((pkt, self.cycle))
            pkt.deq_cycle = self.cycle
            if pkt.unit_res_cycle is not None:
                self.deq_after_resolve.append(self.cycle - pkt.unit_res_cycle)
            self.expected_reads.extend(pkt.reads())

        # decisions and verdicts take effect at this edge
        if dec is not None:
            model.decision(dec, self.cycle)
        if vd is not None:
            vd.vd_cycle = self.cycle
        model.resolve()
        self.count_descriptor_path()
        self.last_resolved = None
        if int(d.res_valid.value):
            pkt = model.unit_resolved(int(d.res_port.value))
            pkt.unit_res_cycle = self.cycle
            if pkt.carve and pkt.qpchg and not pkt.commits:
                self.cover["carve_failed_qpchg"] += 1
            self.last_resolved = pkt
        assert not int(d.lk_int_parity.value), "parity error reported"

    def check_counted_release(self):
        """A packet resolved in the last cycle releases its surplus or its charge in this one."""
        d, pkt = self.dut, self.last_resolved
        valid = int(d.lk_rel1_valid.value)
        amount = 0
        if pkt is not None:
            amount = pkt.surplus if pkt.commits else (pkt.charge if pkt.admit else 0)
        assert valid == int(amount > 0), (
            f"lk_rel1_valid {valid} a cycle after packet {pkt.seq if pkt else None} was resolved")
        if valid:
            op = (int(d.lk_rel1_qid.value), int(d.lk_rel1_cells.value), int(d.lk_rel1_carve.value))
            assert op == (pkt.rel_qid, amount, pkt.carve), f"counted release {op} for packet {pkt.seq}"
            if pkt.commits:
                pkt.surplus_cycle = self.cycle
            if pkt.carve:
                self.cover["carve_surplus" if pkt.commits else "carve_failed_release"] += 1

    def first_fire(self, pkt):
        """The surplus of a packet leaves on lk_rel1 before its first cell is read."""
        if pkt.surplus == 0:
            return
        assert pkt.surplus_cycle is not None and pkt.surplus_cycle < self.cycle, (
            f"packet {pkt.seq}: first cell read in cycle {self.cycle}, surplus released in "
            f"cycle {pkt.surplus_cycle}")
        self.surplus_gaps.append(self.cycle - pkt.surplus_cycle)
        self.cover["surplus_first_read"] += 1

    def count_descriptor_path(self):
        """Where the descriptor of the packet dequeued a cycle ago comes from."""
        queue = self.dut.u_queue
        if not int(queue.deq1_valid_q.value):
            return
        if int(queue.deq1_single_q.value):
            self.cover["desc_from_tail"] += 1
        elif int(queue.deq1_fwd_q.value):
            self.cover["desc_from_write_reg"] += 1
        elif int(queue.g_bank[int(queue.deq1_bank_q.value)].u_dram.fwd_q.value):
            self.cover["desc_from_dram_buffer"] += 1
        else:
            self.cover["desc_from_ram"] += 1

    def check_counters(self):
        """Cell conservation per bank and against the model, every cycle."""
        d, model = self.dut, self.model
        used = int(d.lk_used_cells.value)
        assert used == len(model.owner), f"lk_used_cells {used} model {len(model.owner)}"
        held = int(d.lk_held_cells.value)
        assert held == model.held, f"lk_held_cells {held} model {model.held}"
        total = 0
        for bank in range(self.banks):
            fl = d.g_bank[bank].u_free
            alloc = int(fl.alloc_q.value)
            # the stack and a read in flight hold pairs of rows
            free = (int(fl.head_count_q.value) + int(fl.push_count_q.value) + 2 * int(fl.pair_count_q.value)
                    + self.rows - int(fl.bump_q.value) + 2 * int(fl.read_pending_q.value))
            assert alloc + free == self.rows, f"bank {bank}: {alloc} allocated + {free} free != {self.rows}"
            total += alloc
        assert total == used, f"per-bank allocated {total} != lk_used_cells {used}"

    async def run(self):
        cfg = self.cfg
        await self.start()
        while self.generated < cfg.packets or any(self.sending) or self.fifo:
            await self.step()
            assert self.cycle < cfg.max_cycles, "cycle watchdog: traffic did not finish"
        limit = self.cycle + cfg.drain_cycles
        while True:
            await self.step(traffic=False)
            idle = (not self.dec_heap and not self.vd_heap and not self.expected_reads
                    and self.rq is None and not any(self.model.queues) and not self.deq_pending)
            if idle and not int(self.dut.lk_busy.value) and int(self.dut.lk_used_cells.value) == 0:
                break
            assert self.cycle < limit, "cycle watchdog: the unit did not drain"
        self.final_checks()

    def final_checks(self):
        d, model = self.dut, self.model
        assert not model.owner, f"{len(model.owner)} cells never freed"
        assert model.held == 0 and int(d.lk_held_cells.value) == 0
        assert int(d.lk_q_nonempty.value) == 0
        assert not model.unch_expected, f"uncharges missing: {model.unch_expected}"
        for qid in range(self.nq):
            assert model.rel1_seen[qid] == model.rel_expected[qid], (
                f"queue {qid}: {model.rel1_seen[qid]} true-up or rollback releases, "
                f"expected {model.rel_expected[qid]}")
        assert not model.rel_ops_expected, f"counted releases missing: {model.rel_ops_expected}"
        for port in model.ports:
            assert not port, "packets never resolved"
        assert int(d.lk_bank_live.value) == 0
