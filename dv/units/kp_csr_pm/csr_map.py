"""The register map as the specification gives it, with the block outputs each field drives."""

from dataclasses import dataclass

PRIOS = 8
CNT_W = 15


@dataclass
class Reg:
    name: str
    addr: int
    kind: str
    reset: int
    mask: int = 0
    output: str = ""
    lsb: int = 0
    shadowed: bool = False
    low: int = 0
    high: int = 0xFFFFFFFF

    def stored(self, value):
        return min(max(value & self.mask, self.low), self.high)


def dscp_reset(k):
    return sum(k << (3 * i) for i in range(8))


def port_base(port):
    return 0x1000 + 0x400 * port


def queue_base(port, prio):
    return port_base(port) + 0x100 + 0x20 * prio


def pfc_rx_rate_reset(num_ports):
    return 76800 if num_ports == 1 else 19200


def register_map(num_ports):
    regs = [
        Reg("ID", 0x000, "RO", 0x4B500000 | num_ports),
        Reg("CTRL", 0x004, "RW", 0x100, 0x10F),
        Reg("STATUS", 0x008, "RO", None),
        Reg("INT_STATUS", 0x00C, "W1C", 0),
        Reg("INT_ENABLE", 0x010, "RW", 0, 0x7F),
        Reg("TICK_DIV", 0x014, "RW", 333, 0xFFFF),
        Reg("COMMIT", 0x018, "WO", 0),
        Reg("SHARED_POOL", 0x01C, "RW", 0, 0x7FFF, "cs_shared_pool", 0, True),
        Reg("CNP_INTERVAL", 0x020, "RW", 50, 0x1FFF, "cs_cnp_interval"),
        Reg("WATCHDOG_TIME", 0x024, "RW", 0, 0xFFFF, "cs_wd_time"),
        Reg("SLEEP_IDLE", 0x028, "RW", 100, 0xFFFF, "cs_sleep_idle"),
        Reg("STRICT_MASK", 0x02C, "RW", 0, 0xFF, "cs_strict_mask"),
        Reg("QP_ECN_MIN", 0x030, "RW", 0x7FFF, 0x7FFF, "cs_qp_ecn_min", 0, True),
        Reg("QP_ECN_MAX", 0x034, "RW", 0x7FFF, 0x7FFF, "cs_qp_ecn_max", 0, True),
        Reg("QP_ECN_SLOPE", 0x038, "RW", 0, 0xFFFF, "cs_qp_ecn_slope", 0, True),
    ]
    for prio in range(PRIOS):
        regs.append(Reg(f"DRR_QUANTUM{prio}", 0x040 + 4 * prio, "RW", 2048, 0xFFFF, "cs_drr_quantum", 16 * prio))
    regs += [
        Reg("QP_INDEX", 0x060, "RW", 0, 0xFFF),
        Reg("QP_DATA_LO", 0x064, "RW", 0, 0xFFFFFFFF, "cs_qp_req_data", 0),
        Reg("QP_DATA_HI", 0x068, "RW", 0, 0xFFFFFFFF, "cs_qp_req_data", 32),
        Reg("QP_CMD", 0x06C, "CMD", 0),
        Reg("TIME_US", 0x070, "RO", None),
        Reg("BUF_USED", 0x074, "RO", None),
        Reg("CHARGED", 0x078, "RO", None),
        Reg("SHARED_USED", 0x07C, "RO", 0),
    ]
    for port in range(num_ports):
        base = port_base(port)
        regs += [
            Reg(f"P{port}_CFG_TRUST", base + 0x00, "RW", 0, 0xFF0F, "", 0),
            Reg(f"P{port}_MAX_FRAME", base + 0x04, "RW", 9216, 0x3FFF, "cs_max_frame", 14 * port, low=64, high=16320),
            Reg(f"P{port}_MAC_LO", base + 0x08, "RW", 0, 0xFFFFFFFF, "cs_mac_addr", 48 * port),
            Reg(f"P{port}_MAC_HI", base + 0x0C, "RW", 0, 0xFFFF, "cs_mac_addr", 48 * port + 32),
            Reg(f"P{port}_PCP_MAP", base + 0x10, "RW", 0xFAC688, 0xFFFFFF, "cs_pcp_map", 24 * port),
            Reg(f"P{port}_PAUSE_QUANTA", base + 0x14, "RW", 0xFFFF, 0xFFFF, "cs_pause_quanta", 16 * port),
            Reg(f"P{port}_REFRESH", base + 0x18, "RW", 50000, 0xFFFFF, "cs_refresh", 20 * port),
            Reg(f"P{port}_HEADROOM", base + 0x1C, "RW", 0, 0x7FFF, "cs_headroom", CNT_W * port, True),
        ]
        for k in range(8):
            regs.append(Reg(f"P{port}_DSCP_MAP{k}", base + 0x20 + 4 * k, "RW", dscp_reset(k), 0xFFFFFF,
                            "cs_dscp_map", (port * 64 + 8 * k) * 3))
        regs += [
            Reg(f"P{port}_PFC_RX_EN", base + 0x40, "RW", 0, 0xFF, "cs_pfc_rx_en", 8 * port),
            Reg(f"P{port}_PFC_RX_RATE", base + 0x44, "RW", pfc_rx_rate_reset(num_ports), 0x1FFFF, "cs_pfc_rx_rate",
                17 * port, low=1),
            Reg(f"P{port}_PFC_RX_LIMIT", base + 0x48, "RW", 0, 0xFFFF, "cs_pfc_rx_limit", 16 * port),
            Reg(f"P{port}_PFC_RX_PAUSE", base + 0x4C, "RO", 0),
            Reg(f"P{port}_PFC_RX_STUCK", base + 0x50, "W1C", 0),
            Reg(f"P{port}_TELEM", base + 0x54, "RW", 0, 0x1, "cs_telem_en", port),
            Reg(f"P{port}_CARVE", base + 0x58, "RW", 0, 0x3FFF, "cs_carve", CNT_W * port, True),
            Reg(f"P{port}_CARVE_USED", base + 0x5C, "RO", 0),
        ]
        for prio in range(PRIOS):
            qid = port * PRIOS + prio
            qb = queue_base(port, prio)
            regs += [
                Reg(f"Q{qid}_FLOOR", qb + 0x00, "RW", 0, 0x7FFF, "cs_floor", CNT_W * qid, True),
                Reg(f"Q{qid}_ALPHA", qb + 0x04, "RW", 0, 0xF, "cs_alpha", 4 * qid, True),
                Reg(f"Q{qid}_XOFF", qb + 0x08, "RW", 0x7FFF, 0x7FFF, "cs_xoff", CNT_W * qid, True),
                Reg(f"Q{qid}_XON", qb + 0x0C, "RW", 0, 0x7FFF, "cs_xon", CNT_W * qid, True),
                Reg(f"Q{qid}_ECN_MIN", qb + 0x10, "RW", 0x7FFF, 0x7FFF, "cs_ecn_min", CNT_W * qid, True),
                Reg(f"Q{qid}_ECN_MAX", qb + 0x14, "RW", 0x7FFF, 0x7FFF, "cs_ecn_max", CNT_W * qid, True),
                Reg(f"Q{qid}_ECN_SLOPE", qb + 0x18, "RW", 0, 0xFFFF, "cs_ecn_slope", 16 * qid, True),
            ]
    return regs


def cfg_fields(port, value):
    """CFG splits into three outputs."""
    return {
        "cs_trust_dscp": (port, 1, value & 1),
        "cs_default_prio": (3 * port, 3, (value >> 1) & 7),
        "cs_lossless_mask": (8 * port, 8, (value >> 8) & 0xFF),
    }


def unmapped(num_ports):
    holes = [0x03C, 0x080, 0x0FC, 0x0400, 0x0FFC, 0x1060, 0x107C, 0x1080, 0x10FC, 0x111C, 0x11FC, 0x1200, 0x13FC,
             0x20F0, 0x20F4, 0x20F8, 0x20FC, 0x2450, 0x247C, 0x2480, 0x2FFC, 0x3400, 0x4000, 0x8000, 0xFFFC]
    if num_ports == 1:
        holes += [0x1400, 0x1800, 0x1C1C, 0x1454, 0x1C54, 0x1458, 0x145C, 0x1C58, 0x1C5C, 0x2100, 0x21E0, 0x21E8,
                  0x2300, 0x23E0, 0x3100, 0x33FC]
    else:
        holes += [0x1C60, 0x1CFC, 0x23F0, 0x23F8]
    return holes


def port_counter_addr(port, index):
    return 0x2000 + 0x100 * port + 8 * index


def global_counter_addr(index):
    return 0x2400 + 8 * index


def drop_counter_addr(qid, reason):
    return 0x3000 + 0x20 * qid + 8 * reason
