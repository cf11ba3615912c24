"""Admission pipeline testbench: drivers, cycle monitor and scoreboard."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from adm_model import (CNT_MAX, DEC, HE, PRIOS, AdmissionModel, Config, Op, QE, pack, unpack)
from units.bench_reset import fall_reset

CLOCK_PERIOD_PS = 3000
INIT_CYCLES = 4096
HEADER_QUEUE = 4
SERVICE_BOUND = 64
SLOT_PERIOD = 16
READ_RSP_FIRST = 0x0D
READ_RSP_ONLY = 0x10


class CheckError(AssertionError):
    pass


def field_list(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (i * width)) & mask for i in range(count)]


def flat(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


class AdmissionBench:
    def __init__(self, dut, cfg, seed, max_cycles):
        self.dut = dut
        self.cfg = cfg
        self.ports = cfg.ports
        self.nq = cfg.ports * PRIOS
        self.rng = random.Random(seed)
        self.model = AdmissionModel(cfg)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.pipe = deque([None] * 4, maxlen=4)
        self.expect = {}
        self.errors = []
        # inputs held by the drivers, read by the monitor
        self.he_queue = deque()
        self.he_waiting = deque()
        self.dec_slots = deque()
        self.driven_he = None
        self.side_wait = dict(unch=0, credit=0, reg=0)
        self.last_sweep = None
        self.last_reserved = None
        self.unch_turn = False
        self.overrun_prev = 0
        self.sweeps = []
        self.unch_queue = deque()
        self.cr_queue = deque()
        self.reg_queue = deque()
        self.release_plan = None
        self.commit_plan = None
        self.releases = []
        self.carve_releases = []
        self.driven_releases = []
        self.applied = []
        self.xoff = [0] * self.nq
        self.dropmode = [0] * self.nq
        self.held = 0
        self.now = 0
        self.cnp_ready_prob = 1.0
        self.responses = []
        self.decisions = []
        self.dut_decisions = []
        self.dut_drops = []
        self.dut_events = []
        self.dut_overruns = [0] * self.ports
        self.dut_overrun_total = 0
        self.check_internal = False
        self.stats = dict(hdr=0, admit=0, mark=0, cnp=0, cnp_drop=0, underflow=0, unknown=0,
                          gen_mismatch=0, unch_mismatch=0, hdrm=0, drops=[0, 0, 0, 0], reads=0,
                          overrun=0, reserved=0, rollback_turns=0, overrun_port=[0] * self.ports, carve=0, carve_miss=0)

    # setup
    async def start(self, clock=True):
        dut = self.dut
        self.drive_idle()
        self.apply_config()
        dut.scan_en.value = 0
        # a later round resets with the clock running, from a released rst_n
        if clock:
            await fall_reset(dut.clk, dut.rst_n)
            Clock(dut.clk, CLOCK_PERIOD_PS, unit='ps').start()
        else:
            dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        for _ in range(INIT_CYCLES + 8):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.qc_init_done.value == 1:
                break
            if int(dut.qc_unch_ready.value) or int(dut.qc_cr_ready.value) or int(dut.qc_reg_ready.value):
                raise CheckError('a ready is high before the clear is done')
        else:
            raise CheckError('qc_init_done never rose')
        await RisingEdge(dut.clk)

    def drive_idle(self):
        dut = self.dut
        dut.pa_he_valid.value = 0
        dut.pa_he_data.value = 0
        dut.lk_unch_valid.value = 0
        dut.lk_unch_data.value = 0
        dut.sc_cr_valid.value = 0
        dut.sc_cr_data.value = 0
        dut.cs_qp_req_valid.value = 0
        dut.cs_qp_req_write.value = 0
        dut.cs_qp_req_idx.value = 0
        dut.cs_qp_req_data.value = 0
        dut.lk_rel0_valid.value = 0
        dut.lk_rel0_qid.value = 0
        dut.lk_rel1_valid.value = 0
        dut.lk_rel1_qid.value = 0
        dut.lk_rel1_cells.value = 0
        dut.lk_rel0_carve.value = 0
        dut.lk_rel1_carve.value = 0
        dut.lk_held_cells.value = 0
        dut.pf_xoff.value = 0
        dut.pf_drop_mode.value = 0
        dut.cs_now_us.value = 0
        dut.cnp_tready.value = 1

    def apply_config(self):
        self.drive_set(self.cfg, ('next', 'stage1', 'pool'))
        self.dut.cs_cnp_interval.value = self.cfg.cnp_interval

    def drive_set(self, cfg, parts):
        """Drive parts of a register set: the next floor, the set read in stage 1, the shared pool."""
        dut = self.dut
        # a harness that instantiates the PFC unit ties the next floor to the floor
        if 'next' in parts and hasattr(dut, 'cs_floor_next'):
            dut.cs_floor_next.value = flat(cfg.floor, 15)
        if 'stage1' in parts:
            dut.cs_lossless_mask.value = flat(cfg.lossless, 1)
            dut.cs_headroom.value = flat(cfg.headroom, 15)
            dut.cs_carve.value = flat(cfg.carve, 15)
            dut.cs_floor.value = flat(cfg.floor, 15)
            dut.cs_alpha.value = flat(cfg.alpha, 4)
            dut.cs_ecn_min.value = flat(cfg.ecn_min, 15)
            dut.cs_ecn_max.value = flat(cfg.ecn_max, 15)
            dut.cs_ecn_slope.value = flat(cfg.ecn_slope, 16)
            dut.cs_qp_ecn_min.value = cfg.qp_ecn_min
            dut.cs_qp_ecn_max.value = cfg.qp_ecn_max
            dut.cs_qp_ecn_slope.value = cfg.qp_ecn_slope
        if 'pool' in parts:
            dut.cs_shared_pool.value = cfg.shared_pool

    def commit(self, cfg, cycle, pool_late=True):
        """Change the active set as the register block does for a COMMIT.

        cycle is the one in which the write response rises. The next floor
        changes in that cycle, the set read in stage 1 in the next and the
        shared pool one cycle later. A header event that enters the QP
        pipeline in that cycle or later is judged under cfg. With pool_late
        false the pool moves with the rest of the set, which the checks must
        catch.
        """
        if cfg.lossless != self.cfg.lossless or cfg.cnp_interval != self.cfg.cnp_interval:
            raise CheckError('CFG.LOSSLESS and CNP_INTERVAL are not shadowed')
        self.commit_plan = (cycle, cfg, pool_late)

    def set_for(self, cycle):
        """The register set of a header event entering the QP pipeline in cycle."""
        if self.commit_plan is not None and cycle >= self.commit_plan[0]:
            return self.commit_plan[1]
        return self.cfg

    def drive_commit(self):
        start, cfg, pool_late = self.commit_plan
        step = self.cycle - start
        if step >= 0:
            self.drive_set(cfg, ('next',))
        if step >= 1:
            self.drive_set(cfg, ('stage1',) if pool_late else ('stage1', 'pool'))
        if step >= 2:
            self.drive_set(cfg, ('pool',))
            self.cfg = cfg
            self.model.cfg = cfg
            self.commit_plan = None

    # stimulus
    def header(self, port=0, prio=0, roce=0, qpn=0, ecn=0, cells=1, opcode=None, psn=None,
               ipv=1, l3off=14):
        """A header event; the READ response flag follows the opcode of a RoCEv2 frame."""
        opcode = self.rng.randrange(256) if opcode is None else opcode
        return dict(port=port, prio=prio, roce=roce, qpn=qpn if roce else 0, opcode=opcode,
                    psn=self.rng.randrange(1 << 24) if psn is None else psn,
                    ipv=ipv, l3off=l3off, ecn=ecn, cells=cells,
                    readrsp=int(bool(roce) and READ_RSP_FIRST <= opcode <= READ_RSP_ONLY))

    def send_header(self, he):
        self.he_queue.append(he)

    async def clear_of_slots(self):
        """Wait until the next reserved slot is at least four cycles away.

        Only stimulus timing depends on this, so that operations sent next
        enter the pipeline when the test means them to meet.
        """
        while int(self.dut.u_qpctx.qc_phase.value) >= 11:
            await self.run(1)

    def qp_write(self, idx, valid, tag, ovr_en=0, ovr_prio=0, limit=0):
        data = pack(QE, dict(valid=valid, tag=tag, ovr_en=ovr_en, ovr_prio=ovr_prio, limit=limit))
        self.reg_queue.append(dict(write=1, idx=idx, data=data))

    def qp_read(self, idx):
        self.reg_queue.append(dict(write=0, idx=idx, data=0))

    # the cycle loop: drive, sample, step the model, check
    async def run(self, cycles, driver=None):
        dut = self.dut
        for _ in range(cycles):
            if self.cycle >= self.max_cycles:
                raise CheckError(f'cycle watchdog: {self.max_cycles} cycles passed')
            if driver is not None:
                driver(self)
            self.drive_cycle()
            await ReadOnly()
            self.sample_and_check()
            await RisingEdge(dut.clk)
            self.cycle += 1
        if self.errors:
            raise CheckError('\n'.join(self.errors[:20]))

    def waiting(self):
        return (self.he_queue or self.he_waiting or self.unch_queue or self.cr_queue or
                self.reg_queue)

    async def drain(self, limit=200):
        """Run until every queued operation has left the pipeline and every decision is out."""
        for _ in range(limit):
            if not self.waiting():
                break
            await self.run(1)
        for _ in range(limit):
            await self.run(1)
            if not self.dec_slots:
                break
        await self.run(8)
        if self.waiting() or self.dec_slots:
            raise CheckError('operations or decisions still waiting after the drain')

    def drive_cycle(self):
        dut = self.dut
        if self.commit_plan is not None:
            self.drive_commit()
        # header events have no backpressure
        if self.he_queue:
            he = self.he_queue.popleft()
            self.driven_he = he
            dut.pa_he_valid.value = 1
            dut.pa_he_data.value = pack(HE, he)
        else:
            self.driven_he = None
            dut.pa_he_valid.value = 0
        if self.unch_queue:
            u = self.unch_queue[0]
            dut.lk_unch_valid.value = 1
            dut.lk_unch_data.value = u['qpn'] | (u['gen'] << 24) | (u['cells'] << 28)
        else:
            dut.lk_unch_valid.value = 0
        if self.cr_queue:
            c = self.cr_queue[0]
            dut.sc_cr_valid.value = 1
            dut.sc_cr_data.value = c['qpn'] | (c['gen'] << 24) | (c['junk'] << 28) | (c['cells'] << 32)
        else:
            dut.sc_cr_valid.value = 0
        if self.reg_queue:
            r = self.reg_queue[0]
            dut.cs_qp_req_valid.value = 1
            dut.cs_qp_req_write.value = r['write']
            dut.cs_qp_req_idx.value = r['idx']
            dut.cs_qp_req_data.value = r['data']
        else:
            dut.cs_qp_req_valid.value = 0
        # a plan gives the single release of port 0 as a queue or a (queue,
        # carved) pair, then the counted release of port 1 as a queue, a
        # (queue, cells) pair or a (queue, cells, carved) triple
        plan = self.release_plan(self) if self.release_plan else []
        releases = []
        if len(plan) > 0 and plan[0] is not None:
            q, carve = plan[0] if isinstance(plan[0], tuple) else (plan[0], False)
            releases.append((q, 1, bool(carve)))
            dut.lk_rel0_valid.value = 1
            dut.lk_rel0_qid.value = q
            dut.lk_rel0_carve.value = int(bool(carve))
        else:
            dut.lk_rel0_valid.value = 0
            dut.lk_rel0_qid.value = 0
            dut.lk_rel0_carve.value = 0
        if len(plan) > 1 and plan[1] is not None:
            rel = plan[1] if isinstance(plan[1], tuple) else (plan[1], 1)
            q, k, carve = rel if len(rel) == 3 else rel + (False,)
            releases.append((q, k, bool(carve)))
            dut.lk_rel1_valid.value = 1
            dut.lk_rel1_qid.value = q
            dut.lk_rel1_cells.value = k
            dut.lk_rel1_carve.value = int(bool(carve))
        else:
            dut.lk_rel1_valid.value = 0
            dut.lk_rel1_qid.value = 0
            dut.lk_rel1_cells.value = 0
            dut.lk_rel1_carve.value = 0
        # the plain and the carved releases of this cycle as (queue, cells) pairs
        self.releases = [(q, k) for q, k, carve in releases if not carve]
        self.carve_releases = [(q, k) for q, k, carve in releases if carve]
        self.driven_releases = releases
        dut.lk_held_cells.value = self.held
        dut.pf_xoff.value = flat(self.xoff, 1)
        dut.pf_drop_mode.value = flat(self.dropmode, 1)
        dut.cs_now_us.value = self.now
        self.cnp_ready = 1 if self.rng.random() < self.cnp_ready_prob else 0
        dut.cnp_tready.value = self.cnp_ready

    def error(self, text):
        self.errors.append(f'cycle {self.cycle}: {text}')

    def sample_and_check(self):
        dut = self.dut
        model = self.model
        t = self.cycle

        # header events in arrival order: a new one waits behind the older
        # ones, or is dropped when four already wait and none leaves
        qpctx = dut.u_qpctx
        hdr_go = int(qpctx.qc_grant_hdr.value)
        sweep_go = int(qpctx.qc_grant_sweep.value)
        overrun = int(qpctx.qc_overrun.value)
        overrun_port = None
        if self.driven_he is not None:
            slot = dict(dec=None)
            self.dec_slots.append(slot)
            full = len(self.he_waiting) == HEADER_QUEUE
            if overrun:
                if not full or hdr_go:
                    self.error('overrun drop with room in the header queue')
                slot['dec'] = pack(DEC, dict(port=self.driven_he['port']))
                self.stats['overrun'] += 1
                self.stats['overrun_port'][self.driven_he['port']] += 1
                overrun_port = self.driven_he['port']
            else:
                if full and not hdr_go:
                    self.error('a header event entered a full queue')
                self.he_waiting.append((self.driven_he, slot))
        elif overrun:
            self.error('overrun drop without a header event')

        unch_go = int(dut.lk_unch_valid.value) and int(dut.qc_unch_ready.value)
        cr_go = int(dut.sc_cr_valid.value) and int(dut.qc_cr_ready.value)
        reg_go = int(dut.cs_qp_req_valid.value) and int(dut.qc_reg_ready.value)
        if hdr_go + unch_go + cr_go + reg_go + sweep_go > 1:
            self.error('more than one operation enters the pipeline')
        turn = self.unch_turn and int(dut.lk_unch_valid.value)
        if hdr_go or unch_go:
            self.unch_turn = bool(hdr_go)
        if self.he_waiting and not hdr_go and unch_go and turn and not int(qpctx.qc_reserved.value):
            # a waiting rollback takes its turn after a header event
            self.stats['rollback_turns'] += 1
        elif self.he_waiting and not hdr_go:
            # a waiting header event loses only a reserved slot
            if not (unch_go or cr_go or reg_go or sweep_go):
                self.error('a header event waits while the pipeline is idle')
            if self.last_reserved is not None and t - self.last_reserved < SLOT_PERIOD:
                self.error(f'reserved slots {t - self.last_reserved} cycles apart')
            self.last_reserved = t
            self.stats['reserved'] += 1
        elif not int(qpctx.qc_reserved.value):
            if cr_go and int(dut.lk_unch_valid.value):
                self.error('credit taken in a free slot while a rollback waits')
            if reg_go and (int(dut.lk_unch_valid.value) or int(dut.sc_cr_valid.value)):
                self.error('register command taken in a free slot while a rollback or credit waits')
        if hdr_go and not self.he_waiting:
            self.error('header grant with no header event')

        # service bounds of the side kinds and the sweep
        for name, valid, go in (('unch', int(dut.lk_unch_valid.value), unch_go),
                                ('credit', int(dut.sc_cr_valid.value), cr_go),
                                ('reg', int(dut.cs_qp_req_valid.value), reg_go)):
            self.side_wait[name] = self.side_wait[name] + 1 if valid and not go else 0
            if self.side_wait[name] >= SERVICE_BOUND:
                self.error(f'{name} waited {self.side_wait[name]} cycles')
        if sweep_go:
            if self.last_sweep is not None and t - self.last_sweep > SERVICE_BOUND:
                self.error(f'sweep slots {t - self.last_sweep} cycles apart')
            self.last_sweep = t
            self.sweeps.append(t)
        elif self.last_sweep is not None and t - self.last_sweep > SERVICE_BOUND:
            self.error(f'no sweep for {t - self.last_sweep} cycles')

        op = None
        if hdr_go and self.he_waiting:
            he, slot = self.he_waiting.popleft()
            op = Op('hdr', dict(he), cfg=self.set_for(t))
            op.slot = slot
            self.stats['hdr'] += 1
        elif unch_go:
            op = Op('unch', dict(self.unch_queue.popleft()))
        elif cr_go:
            op = Op('credit', dict(self.cr_queue.popleft()))
        elif reg_go:
            r = self.reg_queue.popleft()
            op = Op('write' if r['write'] else 'read', dict(r))
        op2 = self.pipe[1]
        op3 = self.pipe[2]
        self.pipe.appendleft(op)

        # outputs of this cycle predicted earlier
        self.check_outputs(t)

        # cnp stream, popped with the fifo state at the start of the cycle
        cnp_valid = int(dut.cnp_tvalid.value)
        if cnp_valid != int(model.fifo_count > 0):
            self.error(f'cnp_tvalid {cnp_valid} with {model.fifo_count} requests queued')
        pop = cnp_valid and self.cnp_ready
        if pop and model.fifo:
            want = model.fifo[0]
            got = int(dut.cnp_tdata.value)
            if got != want:
                self.error(f'cnp_tdata {got:#x}, expected {want:#x}')

        # model step: stage 3 of the older operation, then stage 2 of the younger
        if op3 is not None:
            model.op_s3(op3, self.now)
        if op2 is not None:
            model.op_s2(op2, self.xoff, self.dropmode, self.held)
        # releases are registered on entry and reach the counters a cycle later
        model.charge_and_release(op2, self.applied)
        self.applied = self.driven_releases
        push = op3 is not None and op3.kind == 'hdr' and op3.result['cnp_req']
        if pop:
            model.fifo.popleft()
        if push:
            model.fifo.append(op3.data['qpn'] | (op3.data['port'] << 24))
        model.fifo_count += int(push) - int(bool(pop))

        # predictions for the next cycle
        self.overrun_now = overrun
        nxt = dict(pools=(list(model.fu), list(model.su), list(model.hu), list(model.hpu), model.st),
                   occ=list(model.occ), occ_all=[a + b for a, b in zip(model.occ, model.cu)],
                   cu=list(model.cu), cpu=list(model.cpu), st=model.st,
                   cev=[[0, 0] for _ in range(self.ports)], hdrm_nz=[int(h != 0) for h in model.hu], ct=model.ct,
                   gev=[0] * 4 + [self.overrun_now], ev=[[0] * 6 for _ in range(self.ports)], dec=None, rsp=None,
                   enq=None, drop=None, lossless_int=0, oev=[0] * self.ports)
        if overrun_port is not None:
            nxt['oev'][overrun_port] = 1
        if op2 is not None:
            nxt['gev'] = list(op2.result['gev']) + [self.overrun_now]
            if op2.kind == 'hdr':
                res = op2.result
                port = res['q'] // PRIOS
                nxt['cev'][port] = [int(res['carve']), int(res['carve_miss'])]
                self.stats['carve'] += int(res['carve'])
                self.stats['carve_miss'] += int(res['carve_miss'])
                if res['admit'] and not res['carve']:
                    nxt['enq'] = (res['q'], int(res['to_hdrm'] and res['r'] > 0))
                    if res['to_hdrm'] and res['r'] > 0:
                        self.stats['hdrm'] += 1
                if res['drop'] is not None:
                    nxt['drop'] = (res['q'], res['drop'])
                    self.stats['drops'][res['drop']] += 1
                nxt['lossless_int'] = int(res['lossless_int'])
            for k, name in ((0, 'unknown'), (1, 'gen_mismatch'), (2, 'underflow'), (3, 'unch_mismatch')):
                self.stats[name] += op2.result['gev'][k]
        if op3 is not None:
            if op3.kind == 'hdr':
                op3.slot['dec'] = model.decision(op3)
                port, bits = model.events(op3)
                nxt['ev'][port] = bits
                self.stats['admit'] += int(op3.result['admit'])
                self.stats['mark'] += int(op3.result['mark'])
                self.stats['cnp'] += int(op3.result['cnp_req'])
                self.stats['cnp_drop'] += int(op3.result['cnp_drop'])
                self.decisions.append((op3.data, op3.result))
            elif op3.kind in ('read', 'write'):
                nxt['rsp'] = op3.result['rsp']
                self.stats['reads'] += 1
        self.expect[t + 1] = nxt

    def check_outputs(self, t):
        dut = self.dut
        exp = self.expect.pop(t, None)
        if exp is None:
            return
        occ = field_list(int(dut.ad_pp_occ.value), 15, self.nq)
        if occ != exp['occ']:
            self.error(f'ad_pp_occ {occ}, expected {exp["occ"]}')
        occ_all = field_list(int(dut.ad_pp_occ_all.value), 15, self.nq)
        if occ_all != exp['occ_all']:
            self.error(f'ad_pp_occ_all {occ_all}, expected {exp["occ_all"]}')
        cpu = field_list(int(dut.ad_carve_port_used.value), 15, self.ports)
        if cpu != exp['cpu']:
            self.error(f'ad_carve_port_used {cpu}, expected {exp["cpu"]}')
        if int(dut.ad_shared_total.value) != exp['st']:
            self.error(f'ad_shared_total {int(dut.ad_shared_total.value)}, expected {exp["st"]}')
        cev = [field_list(w, 1, 2) for w in field_list(int(dut.ad_carve_ev.value), 2, self.ports)]
        if cev != exp['cev']:
            self.error(f'ad_carve_ev {cev}, expected {exp["cev"]}')
        if self.check_internal:
            cu = self.read_carve()
            if cu != exp['cu']:
                self.error(f'carve_used {cu}, expected {exp["cu"]}')
        hnz = field_list(int(dut.ad_pp_hdrm_nz.value), 1, self.nq)
        if hnz != exp['hdrm_nz']:
            self.error(f'ad_pp_hdrm_nz {hnz}, expected {exp["hdrm_nz"]}')
        if int(dut.ad_charged.value) != exp['ct']:
            self.error(f'ad_charged {int(dut.ad_charged.value)}, expected {exp["ct"]}')
        gev = field_list(int(dut.ad_gev.value), 1, 5)
        if gev != exp['gev']:
            self.error(f'ad_gev {gev}, expected {exp["gev"]}')
        ev = [field_list(w, 1, 6) for w in field_list(int(dut.ad_ev.value), 6, self.ports)]
        if any(any(bits) for bits in ev):
            self.dut_events.append(ev)
        if ev != exp['ev']:
            self.error(f'ad_ev {ev}, expected {exp["ev"]}')
        oev = field_list(int(dut.ad_overrun_ev.value), 1, self.ports)
        self.dut_overruns = [count + bit for count, bit in zip(self.dut_overruns, oev)]
        self.dut_overrun_total += gev[4]
        if oev != exp['oev']:
            self.error(f'ad_overrun_ev {oev}, expected {exp["oev"]}')
        # decisions follow the arrival order, with an overrun drop in its place
        dec_valid = int(dut.ad_dec_valid.value)
        if dec_valid:
            got = int(dut.ad_dec_data.value)
            self.dut_decisions.append(unpack(DEC, got))
            want = self.dec_slots.popleft()['dec'] if self.dec_slots else None
            if want is None:
                self.error('decision before its header event was decided')
            elif got != want:
                g, w = unpack(DEC, got), unpack(DEC, want)
                diff = {k: (g[k], w[k]) for k in g if g[k] != w[k]}
                self.error(f'decision fields differ (got, expected): {diff}')
        rsp_valid = int(dut.qc_reg_rsp_valid.value)
        if exp['rsp'] is None:
            if rsp_valid:
                self.error('unexpected register response')
        elif not rsp_valid:
            self.error('missing register response')
        else:
            got = int(dut.qc_reg_rsp_data.value)
            want = exp['rsp']
            if got != want:
                g, w = unpack(QE, got), unpack(QE, want)
                diff = {k: (g[k], w[k]) for k in g if g[k] != w[k]}
                # the sweep may have cleared a flag whose interval had passed
                sweep_only = (set(diff) == {'recent'} and w['recent'] == 1 and
                              (self.now - w['last']) % 8192 >= self.cfg.cnp_interval)
                if not sweep_only:
                    self.error(f'register response fields differ (got, expected): {diff}')
            self.responses.append(got)
        if self.check_internal:
            got = self.read_pools()
            if got != exp['pools']:
                self.error(f'pool counters (floor, shared, headroom, port headroom, shared total) '
                           f'{got}, expected {exp["pools"]}')
        enq_valid = int(dut.ad_enq_valid.value)
        if exp['enq'] is None:
            if enq_valid:
                self.error('unexpected ad_enq_valid')
        elif not enq_valid:
            self.error('missing ad_enq_valid')
        else:
            got = (int(dut.ad_enq_qid.value), int(dut.ad_enq_hdrm.value))
            if got != exp['enq']:
                self.error(f'enqueue report {got}, expected {exp["enq"]}')
        drop_valid = int(dut.ad_drop_valid.value)
        if exp['drop'] is None:
            if drop_valid:
                self.error('unexpected ad_drop_valid')
        elif not drop_valid:
            self.error('missing ad_drop_valid')
        else:
            got = (int(dut.ad_drop_qid.value), int(dut.ad_drop_reason.value))
            self.dut_drops.append(got)
            if got != exp['drop']:
                self.error(f'drop report {got}, expected {exp["drop"]}')
        if int(dut.ad_int_lossless.value) != exp['lossless_int']:
            self.error(f'ad_int_lossless {int(dut.ad_int_lossless.value)}, expected {exp["lossless_int"]}')


    def read_pools(self):
        admit = self.dut.u_admit
        counters = admit.u_queue
        fu, su, hu = [], [], []
        for q in range(self.nq):
            block = counters.g_queue[q]
            fu.append(int(block.floor_used.value))
            su.append(int(block.shared_used.value))
            hu.append(int(block.headroom_used.value))
        hpu = [int(counters.g_port[p].headroom_used.value) for p in range(self.ports)]
        return (fu, su, hu, hpu, int(admit.ad_shared_total.value))

    def read_carve(self):
        # no carve register by queue, so it is the whole occupancy less the pool one
        occ = field_list(int(self.dut.ad_pp_occ.value), 15, self.nq)
        occ_all = field_list(int(self.dut.ad_pp_occ_all.value), 15, self.nq)
        return [whole - pool for whole, pool in zip(occ_all, occ)]


# release plans
def random_releases(prob, counted=0.0):
    """Release cells that the counters hold, a single cell and a counted release a cycle.

    With probability counted the second release takes a random share of its
    queue's cells instead of one. Carved cells are released as carved ones,
    picked with the chance of their share of the queue's cells.
    """
    def plan(bench):
        out = [None, None]
        avail = {False: list(bench.model.occ), True: list(bench.model.cu)}
        for carve, pairs in ((False, bench.releases), (True, bench.carve_releases)):
            for q, k in pairs:
                avail[carve][q] -= k
        for slot in range(2):
            if bench.rng.random() < prob:
                busy = [(q, c) for c in (False, True) for q in range(bench.nq) if avail[c][q] > 0]
                if busy:
                    q, carve = bench.rng.choice(busy)
                    k = 1
                    if slot == 1 and bench.rng.random() < counted:
                        k = bench.rng.randint(1, min(avail[carve][q], 255))
                    avail[carve][q] -= k
                    out[slot] = (q, k, carve) if slot == 1 else (q, carve)
        return out
    return plan


def random_config(rng, ports, roomy=True):
    nq = ports * PRIOS
    cfg = Config(ports=ports)
    cfg.lossless = [rng.randrange(2) for _ in range(nq)]
    cfg.headroom = [rng.choice([0, 8, 40, 200]) for _ in range(ports)]
    cfg.floor = [rng.choice([0, 2, 10, 30]) for _ in range(nq)]
    cfg.alpha = [rng.randrange(-8, 8) for _ in range(nq)]
    cfg.shared_pool = rng.choice([0, 50, 300, 2000]) if roomy else rng.choice([0, 20, 60])
    cfg.ecn_min = [rng.choice([0, 5, 20, CNT_MAX]) for _ in range(nq)]
    cfg.ecn_max = [m + rng.choice([0, 3, 40, 400]) if m != CNT_MAX else CNT_MAX for m in cfg.ecn_min]
    cfg.ecn_max = [min(m, CNT_MAX) for m in cfg.ecn_max]
    cfg.ecn_slope = [rng.choice([0, 1, 300, 5000, 65535]) for _ in range(nq)]
    cfg.qp_ecn_min = rng.choice([0, 10, CNT_MAX])
    cfg.qp_ecn_max = min(cfg.qp_ecn_min + rng.choice([5, 50, 500]), CNT_MAX)
    cfg.qp_ecn_slope = rng.choice([0, 7, 2000, 65535])
    cfg.cnp_interval = rng.choice([0, 1, 3, 20])
    return cfg
