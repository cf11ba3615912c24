"""Reference models for the scheduler unit tests.

The arbiter model follows the scheduling rules cycle by cycle from the inputs the
scheduler sees: strict priorities first, then deficit round robin per priority with
a new round when no busy priority has credit left, and round robin over the ports
of one priority. A dequeue is charged when its length is reported. A priority with
an uncharged dequeue is served again only if its deficit covers a maximum frame or
no other busy priority has credit. A priority with a quantum of 0 is never served,
and its credit is dropped.
"""

import re
from pathlib import Path

PRIOS = 8
MAX_FRAME = 9216
FCS_BYTES = 4
CELL_BYTES = 64


def load_fields(*names):
    """Integer localparams of the shared include files."""
    fields = {}
    include = Path(__file__).resolve().parents[3] / "rtl" / "include"
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for name in names:
        for match in pattern.finditer((include / name).read_text()):
            value = match.group(2).strip()
            if "'" in value:
                base = {"h": 16, "d": 10, "b": 2}[value.split("'")[1][0].lower()]
                value = int(value.split("'")[1][1:].replace("_", ""), base)
            else:
                try:
                    value = int(value)
                except ValueError:
                    continue
            fields[match.group(1)] = value
    return fields


DEPTH_MAX = (1 << 14) - 1


def trailer(enq_depth, deq_depth):
    """The 4-byte telemetry word in network byte order: 4 reserved zero bits, then the two depths."""
    assert 0 <= enq_depth <= DEPTH_MAX and 0 <= deq_depth <= DEPTH_MAX
    return ((enq_depth << 14) | deq_depth).to_bytes(4, "big")


def host_beats(length, telem):
    """Beats and last-beat bytes of a packet of frame length F without FCS, stamped or not."""
    size = length + FCS_BYTES if telem else length
    return (size + CELL_BYTES - 1) // CELL_BYTES, (size - 1) % CELL_BYTES + 1


class ArbiterModel:
    """Strict priority plus DRR, one decision per cycle."""

    def __init__(self, num_ports):
        self.num_ports = num_ports
        self.last_qid = None
        self.cur = 0
        self.port_ptr = [0] * PRIOS
        self.deficit = [0] * PRIOS
        self.pend = [0] * PRIOS
        self.min_deficit = [0] * PRIOS
        # the scheduler judges a new round with the quanta of the cycle before
        self.last_quanta = [0] * PRIOS

    def step(self, nonempty, deq_ready, done, strict_mask, quanta):
        """Returns the expected dequeue (qid or None) and advances one cycle."""
        elig = nonempty
        if self.last_qid is not None:
            elig &= ~(1 << self.last_qid)
        ready = [False] * PRIOS
        busy = [False] * PRIOS
        for port in range(self.num_ports):
            for prio in range(PRIOS):
                qid = port * PRIOS + prio
                ready[prio] |= bool((elig >> qid) & 1)
                busy[prio] |= bool((nonempty >> qid) & 1)
        strict = [bool((strict_mask >> p) & 1) for p in range(PRIOS)]

        drr_busy = [busy[p] and not strict[p] for p in range(PRIOS)]
        replenish = any(drr_busy) and not any(drr_busy[p] and self.deficit[p] > 0 for p in range(PRIOS))

        # strict priorities, highest first; a busy one blocks everything below
        sel = None
        strict_busy = [p for p in range(PRIOS) if strict[p] and busy[p]]
        if strict_busy:
            top = max(strict_busy)
            if ready[top]:
                sel = top
        else:
            credit = [self.deficit[p] + (self.last_quanta[p] if replenish else 0) for p in range(PRIOS)]
            for i in range(PRIOS):
                p = (self.cur + i) % PRIOS
                others = any(drr_busy[o] and credit[o] > 0 for o in range(PRIOS) if o != p)
                if (not strict[p] and quanta[p] != 0 and ready[p] and credit[p] > 0
                        and (self.pend[p] == 0 or credit[p] > MAX_FRAME or not others)):
                    sel = p
                    break
        choice = None
        if sel is not None and deq_ready:
            last = self.port_ptr[sel]
            for i in range(1, self.num_ports + 1):
                port = (last + i) % self.num_ports
                if (elig >> (port * PRIOS + sel)) & 1:
                    choice = port * PRIOS + sel
                    break
            assert choice is not None

        # state update
        for p in range(PRIOS):
            if strict[p]:
                self.deficit[p] = 0
                continue
            if replenish:
                if drr_busy[p]:
                    self.deficit[p] += quanta[p]
                elif self.deficit[p] > 0:
                    self.deficit[p] = 0
            if quanta[p] == 0 and self.deficit[p] > 0:
                self.deficit[p] = 0
            if done is not None and done[0] % PRIOS == p:
                self.deficit[p] -= done[1]
            self.min_deficit[p] = min(self.min_deficit[p], self.deficit[p])
        if choice is not None:
            prio = choice % PRIOS
            self.port_ptr[prio] = choice // PRIOS
            if not strict_busy:
                self.cur = prio
            self.pend[prio] += 1
        if done is not None:
            self.pend[done[0] % PRIOS] -= 1
        self.last_qid = choice
        self.last_quanta = list(quanta)
        return choice


def ones_complement_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ce_rewrite(frame, ipv, l3off, fields):
    """Frame bytes after the CE rewrite, with the IPv4 checksum computed anew."""
    out = bytearray(frame)
    if ipv == fields["KP_IPV_4"]:
        if out[l3off + 1] & 3 in (1, 2):
            out[l3off + 1] |= 3
            ihl = (out[l3off] & 0xF) * 4
            out[l3off + 10:l3off + 12] = b"\x00\x00"
            csum = ~ones_complement_sum(bytes(out[l3off:l3off + ihl])) & 0xFFFF
            out[l3off + 10:l3off + 12] = csum.to_bytes(2, "big")
    elif ipv == fields["KP_IPV_6"]:
        if (out[l3off + 1] >> 4) & 3 in (1, 2):
            out[l3off + 1] |= 0x30
    return bytes(out)
