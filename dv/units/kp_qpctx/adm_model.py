"""Reference model of admission, after the interface specification.

The rules are those of the sections Admission, QP context, and ECN marking
and CNP requests. Stage 2 and stage 3 of each operation are applied in grant
order in the cycle they occur, so every output is predicted to the cycle.
A header event is judged wholly under the register set it carries, which the
bench picks by the cycle it enters the QP pipeline (see Where requests meet).
"""

from collections import deque
from dataclasses import dataclass, field

PRIOS = 8
CELLS = 16384
MARGIN = 256
CNT_MAX = 0x7FFF
DEPTH_MAX = 0x3FFF
LFSR_SEED = 0xACE1
LFSR_POLY = 0xB400

# header event fields
HE = dict(port=(0, 2), prio=(2, 3), roce=(5, 1), qpn=(6, 24), opcode=(30, 8), psn=(38, 24),
          ipv=(62, 2), l3off=(64, 5), ecn=(69, 2), cells=(71, 8), readrsp=(79, 1))
# decision fields
DEC = dict(port=(0, 2), admit=(2, 1), qprio=(3, 3), aprio=(6, 3), cells=(9, 8), roce=(17, 1),
           qpn=(18, 24), gen=(42, 4), opcode=(46, 8), psn=(54, 24), cein=(78, 1), mark=(79, 1),
           ipv=(80, 2), l3off=(82, 5), qpchg=(87, 1), enqd=(88, 14), carve=(102, 1))
# qp entry fields
QE = dict(valid=(0, 1), tag=(1, 12), gen=(13, 4), ovr_en=(17, 1), ovr_prio=(18, 3),
          limit=(21, 14), occ=(35, 15), recent=(50, 1), last=(51, 13))

DR_POOL, DR_CAP, DR_QPLIMIT, DR_DROPMODE = 0, 1, 2, 3
EV_UNKNOWN, EV_ADMIT, EV_MARK, EV_QPLIMIT, EV_CNP_REQ, EV_CNP_DROP = range(6)
CARVE_EV_ADMIT, CARVE_EV_MISS = range(2)
GEV_CR_UNKNOWN, GEV_CR_GEN, GEV_CR_UNDERFLOW, GEV_UNCH_GEN = range(4)

ECT0, ECT1, CE = 2, 1, 3


def pack(layout, values):
    word = 0
    for name, (lsb, width) in layout.items():
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word |= value << lsb
    return word


def unpack(layout, word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


def lfsr_step(state):
    return (state >> 1) ^ (LFSR_POLY if state & 1 else 0)


def judge(depth, low, high, slope, draw):
    if depth < low:
        return False
    if depth > high:
        return True
    return (depth - low) * slope > draw


def is_ect(ecn):
    return ecn in (ECT0, ECT1)


@dataclass
class Config:
    ports: int
    lossless: list = None
    headroom: list = None
    floor: list = None
    alpha: list = None
    ecn_min: list = None
    ecn_max: list = None
    ecn_slope: list = None
    shared_pool: int = 0
    qp_ecn_min: int = CNT_MAX
    qp_ecn_max: int = CNT_MAX
    qp_ecn_slope: int = 0
    cnp_interval: int = 50
    carve: list = None

    def __post_init__(self):
        nq = self.ports * PRIOS
        self.carve = self.carve or [0] * self.ports
        self.lossless = self.lossless or [0] * nq
        self.headroom = self.headroom or [0] * self.ports
        self.floor = self.floor or [0] * nq
        self.alpha = self.alpha or [0] * nq
        self.ecn_min = self.ecn_min or [CNT_MAX] * nq
        self.ecn_max = self.ecn_max or [CNT_MAX] * nq
        self.ecn_slope = self.ecn_slope or [0] * nq


@dataclass
class Entry:
    valid: int = 0
    tag: int = 0
    gen: int = 0
    ovr_en: int = 0
    ovr_prio: int = 0
    limit: int = 0
    occ: int = 0
    recent: int = 0
    last: int = 0

    def word(self):
        return pack(QE, self.__dict__)


@dataclass
class Op:
    kind: str
    data: dict = field(default_factory=dict)
    result: dict = field(default_factory=dict)
    # the register set of a header event, when it is not the model's own
    cfg: Config = None


class AdmissionModel:
    def __init__(self, cfg):
        self.cfg = cfg
        nq = cfg.ports * PRIOS
        self.nq = nq
        self.qp = [Entry() for _ in range(4096)]
        self.fu = [0] * nq
        self.su = [0] * nq
        self.hu = [0] * nq
        self.occ = [0] * nq
        self.hpu = [0] * cfg.ports
        self.cu = [0] * nq
        self.cpu = [0] * cfg.ports
        self.st = 0
        self.ct = 0
        self.lfsr = [LFSR_SEED ^ p for p in range(cfg.ports)]
        self.fifo = deque()
        self.fifo_count = 0

    # qp context operations, applied in grant order
    def entry(self, qpn):
        return self.qp[qpn & 0xFFF]

    def known(self, qpn):
        e = self.entry(qpn)
        return e.valid and e.tag == (qpn >> 12)

    def op_s2(self, op, xoff, dropmode, held):
        """Stage 2 of one operation: entry update and, for a header, admission."""
        res = op.result
        res['gev'] = [0] * 4
        if op.kind == 'hdr':
            self.admit(op, xoff, dropmode, held)
        elif op.kind == 'unch':
            e = self.entry(op.data['qpn'])
            if e.valid and e.tag == (op.data['qpn'] >> 12) and e.gen == op.data['gen']:
                e.occ = max(e.occ - op.data['cells'], 0)
            else:
                res['gev'][GEV_UNCH_GEN] = 1
        elif op.kind == 'credit':
            e = self.entry(op.data['qpn'])
            if not e.valid or e.tag != (op.data['qpn'] >> 12):
                res['gev'][GEV_CR_UNKNOWN] = 1
            elif e.gen != op.data['gen']:
                res['gev'][GEV_CR_GEN] = 1
            elif op.data['cells'] > e.occ:
                e.occ = 0
                res['gev'][GEV_CR_UNDERFLOW] = 1
            else:
                e.occ -= op.data['cells']
        elif op.kind == 'write':
            e = self.qp[op.data['idx']]
            new = unpack(QE, op.data['data'])
            install = new['valid'] and (not e.valid or e.tag != new['tag'])
            e.valid, e.tag = new['valid'], new['tag']
            e.ovr_en, e.ovr_prio, e.limit = new['ovr_en'], new['ovr_prio'], new['limit']
            if install:
                e.gen = (e.gen + 1) & 0xF
                e.occ = 0
                e.recent = 0
                e.last = 0

    def admit(self, op, xoff, dropmode, held):
        cfg = op.cfg or self.cfg
        he = op.data
        res = op.result
        port, prio, n = he['port'], he['prio'], he['cells']
        q = port * PRIOS + prio
        roce = he['roce']
        known = roce and self.known(he['qpn'])
        e = self.entry(he['qpn'])
        lossless = cfg.lossless[q]
        readrsp = he.get('readrsp', 0)
        res.update(q=q, known=bool(known), admit=False, drop=None, lossless_int=False, force=False,
                   to_hdrm=False, r=0, qdepth=self.occ[q] + self.cu[q], qpdepth=e.occ if known else 0,
                   carve=False, carve_miss=False)
        qp_over = known and e.limit != 0 and e.occ + n > e.limit
        if roce and not known:
            pass
        elif dropmode[q]:
            res['drop'] = DR_DROPMODE
        elif self.ct + held + n > CELLS - MARGIN:
            res['drop'] = DR_CAP
            res['lossless_int'] = bool(lossless)
        elif readrsp and self.cpu[port] + n <= cfg.carve[port]:
            res.update(admit=True, carve=True, f=0, r=0)
            qp_over = False
        elif qp_over and not lossless:
            res['drop'] = DR_QPLIMIT
        else:
            fu = self.fu[q]
            floor = cfg.floor[q]
            f = 0 if fu >= floor else min(n, floor - fu)
            r = n - f
            free = max(cfg.shared_pool - self.st, 0)
            a = cfg.alpha[q]
            thr = free << a if a >= 0 else free >> (-a)
            thr = min(thr, CNT_MAX)
            shared_ok = r == 0 or (r <= free and self.su[q] < thr)
            if shared_ok and not (lossless and xoff[q]):
                res.update(admit=True, f=f, r=r)
            elif lossless and self.hpu[port] + r <= cfg.headroom[port]:
                res.update(admit=True, f=f, r=r, to_hdrm=True)
            else:
                res['drop'] = DR_POOL
                res['lossless_int'] = bool(lossless)
        if readrsp and not res['carve'] and res['drop'] not in (DR_DROPMODE, DR_CAP) and \
                not (roce and not known):
            res['carve_miss'] = cfg.carve[port] != 0
        if res['admit']:
            res['force'] = bool(qp_over)
            if known and not res['carve']:
                e.occ = min(e.occ + n, CNT_MAX)
        res['gen'] = e.gen if known else 0
        res['qprio'] = e.ovr_prio if (known and e.ovr_en) else prio

    def charge_and_release(self, op, releases):
        """Counter update of one cycle: the stage-2 charge plus the releases.

        Each release is a (queue, cells, carved) triple. Releases of one queue
        in one cycle that are not carved are summed and taken headroom first,
        then shared, then floor. Carved ones are taken from the carve only.
        """
        takes = {}
        carved = [0] * self.nq
        for q, k, carve in releases:
            if carve:
                carved[q] += k
            else:
                takes[q] = takes.get(q, 0) + k
        nh = [0] * self.nq
        ns = [0] * self.nq
        nf = [0] * self.nq
        for q, k in takes.items():
            h = min(k, self.hu[q])
            s = min(k - h, self.su[q])
            nh[q], ns[q], nf[q] = h, s, k - h - s
        if op is not None and op.kind == 'hdr' and op.result['admit']:
            res = op.result
            q = res['q']
            port = q // PRIOS
            if res['carve']:
                self.cu[q] += op.data['cells']
                self.cpu[port] += op.data['cells']
            else:
                self.occ[q] += op.data['cells']
            self.ct += op.data['cells']
            self.fu[q] += res['f']
            if res['carve']:
                pass
            elif res['to_hdrm']:
                self.hu[q] += res['r']
                self.hpu[port] += res['r']
            else:
                self.su[q] += res['r']
                self.st += res['r']
        for q in range(self.nq):
            self.hu[q] -= nh[q]
            self.su[q] -= ns[q]
            self.fu[q] -= nf[q]
            self.occ[q] -= nh[q] + ns[q] + nf[q]
            self.hpu[q // PRIOS] -= nh[q]
            self.st -= ns[q]
            self.cu[q] -= carved[q]
            self.cpu[q // PRIOS] -= carved[q]
        self.ct -= sum(k for _, k, _ in releases)
        for value in self.fu + self.su + self.hu + self.occ + self.hpu + self.cu + self.cpu + [self.st, self.ct]:
            assert 0 <= value <= CNT_MAX, 'counter out of range in the model'

    def op_s3(self, op, now):
        """Stage 3 of one operation: mark, CNP request, register response."""
        res = op.result
        if op.kind in ('read', 'write'):
            idx = op.data['idx']
            res['rsp'] = self.qp[idx].word()
            return
        if op.kind != 'hdr':
            return
        he = op.data
        cfg = op.cfg or self.cfg
        ect = is_ect(he['ecn'])
        mark = False
        if res['admit'] and ect:
            port = he['port']
            draw = self.lfsr[port]
            self.lfsr[port] = lfsr_step(draw)
            q = res['q']
            jq = judge(res['qdepth'], cfg.ecn_min[q], cfg.ecn_max[q], cfg.ecn_slope[q], draw)
            jqp = res['known'] and judge(res['qpdepth'], cfg.qp_ecn_min, cfg.qp_ecn_max,
                                         cfg.qp_ecn_slope, draw)
            mark = jq or jqp or res['force']
        res['mark'] = mark
        res['cnp_req'] = res['cnp_drop'] = False
        if res['admit'] and res['known'] and (mark or he['ecn'] == CE):
            e = self.entry(he['qpn'])
            elapsed = (now - e.last) % 8192
            if not e.recent or elapsed >= cfg.cnp_interval:
                if self.fifo_count < 4:
                    res['cnp_req'] = True
                    e.recent = 1
                    e.last = now % 8192
                else:
                    res['cnp_drop'] = True

    def decision(self, op):
        he = op.data
        res = op.result
        roce = he['roce']
        return pack(DEC, dict(
            port=he['port'], admit=int(res['admit']), qprio=res['qprio'], aprio=he['prio'],
            cells=he['cells'], roce=roce, qpn=he['qpn'] if roce else 0,
            gen=res['gen'], opcode=he['opcode'] if roce else 0, psn=he['psn'] if roce else 0,
            cein=int(he['ecn'] == CE), mark=int(res['mark']), ipv=he['ipv'], l3off=he['l3off'],
            qpchg=int(res['admit'] and res['known'] and not res['carve']),
            enqd=min(res['qdepth'], DEPTH_MAX), carve=int(res['carve'])))

    def events(self, op):
        he = op.data
        res = op.result
        bits = [0] * 6
        bits[EV_UNKNOWN] = int(bool(he['roce']) and not res['known'])
        bits[EV_ADMIT] = int(res['admit'])
        bits[EV_MARK] = int(res['mark'])
        bits[EV_QPLIMIT] = int(res['force'])
        bits[EV_CNP_REQ] = int(res['cnp_req'])
        bits[EV_CNP_DROP] = int(res['cnp_drop'])
        return he['port'], bits
