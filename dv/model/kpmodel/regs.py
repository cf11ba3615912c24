# global registers
ID = 0x000
CTRL = 0x004
STATUS = 0x008
INT_STATUS = 0x00C
INT_ENABLE = 0x010
TICK_DIV = 0x014
COMMIT = 0x018
SHARED_POOL = 0x01C
CNP_INTERVAL = 0x020
WATCHDOG_TIME = 0x024
SLEEP_IDLE = 0x028
STRICT_MASK = 0x02C
QP_ECN_MIN = 0x030
QP_ECN_MAX = 0x034
QP_ECN_SLOPE = 0x038
DRR_QUANTUM = 0x040
QP_INDEX = 0x060
QP_DATA_LO = 0x064
QP_DATA_HI = 0x068
QP_CMD = 0x06C
TIME_US = 0x070
BUF_USED = 0x074
CHARGED = 0x078
SHARED_USED = 0x07C

# ctrl and status fields
CTRL_PORT_EN_MASK = 0xF
CTRL_SLEEP_EN = 1 << 8
STATUS_QP_INIT_DONE = 1 << 0
STATUS_Q_STOPPED = 1 << 1
STATUS_BANK_AWAKE_LSB = 8
STATUS_BANK_LIVE_LSB = 16

QP_CMD_READ = 1
QP_CMD_WRITE = 2
QP_CMD_BUSY = 1

# port block
PORT_BASE = 0x1000
PORT_STRIDE = 0x400
P_CFG = 0x000
P_MAX_FRAME = 0x004
P_MAC_LO = 0x008
P_MAC_HI = 0x00C
P_PCP_MAP = 0x010
P_PAUSE_QUANTA = 0x014
P_REFRESH = 0x018
P_HEADROOM = 0x01C
P_DSCP_MAP = 0x020
P_PFC_RX_EN = 0x040
P_PFC_RX_RATE = 0x044
P_PFC_RX_LIMIT = 0x048
P_PFC_RX_PAUSE = 0x04C
P_PFC_RX_STUCK = 0x050
P_TELEM = 0x054
P_CARVE = 0x058
P_CARVE_USED = 0x05C

# telemetry enable
TELEM_EN = 1

# PFC_RX_RATE after reset, by NUM_PORTS
PFC_RX_RATE_RESET = {1: 76800, 4: 19200}

# queue block inside a port block
Q_BASE = 0x100
Q_STRIDE = 0x20
Q_FLOOR = 0x00
Q_ALPHA = 0x04
Q_XOFF = 0x08
Q_XON = 0x0C
Q_ECN_MIN = 0x10
Q_ECN_MAX = 0x14
Q_ECN_SLOPE = 0x18

# statistics
PSTAT_BASE = 0x2000
PSTAT_STRIDE = 0x100
GSTAT_BASE = 0x2400
DSTAT_BASE = 0x3000

PORT_STATS = (
    "RX_FRAMES",
    "DROP_RUNT",
    "DROP_FCS",
    "DROP_OVERSIZE",
    "DISCARD_SYNC",
    "DROP_IPCSUM",
    "DROP_ICRC",
    "DROP_LENGTH",
    "DROP_UNKNOWN_QP",
    "ADMIT",
    "ECN_MARK",
    "QP_LIMIT_MARK",
    "CNP_REQ",
    "CNP_DROP",
    "PFC_XOFF_FRAMES",
    "PFC_XON_FRAMES",
    "DROP_OVERFLOW",
    "DROP_OVERRUN",
    "PFC_RX_FRAMES",
    "CTRL_DISCARD",
) + tuple(f"PFC_RX_XOFF{prio}" for prio in range(8)) + (
    "CARVE_ADMIT",
    "CARVE_MISS",
)

GLOBAL_STATS = (
    "HOST_PKTS",
    "CR_UNKNOWN_QP",
    "CR_GEN_MISMATCH",
    "CR_UNDERFLOW",
    "UNCH_GEN_MISMATCH",
    "ECC_CORRECTED",
    "ECC_UNCORRECTABLE",
    "DROP_NO_FREE_CELL",
    "STORM",
    "DROP_OVERRUN",
)

DROP_REASONS = ("POOL", "CAP", "QPLIMIT", "DROPMODE")

# interrupt causes
INT_LOSSLESS_DROP = 0
INT_CR_UNDERFLOW = 1
INT_ECC_UNCORRECTABLE = 2
INT_NO_FREE_CELL = 3
INT_STORM = 4
INT_PARITY_FATAL = 5
INT_PFC_RX_STUCK = 6
INT_CAUSES = 0x7F


def port_reg(port, offset):
    return PORT_BASE + PORT_STRIDE * port + offset


def queue_reg(port, prio, offset):
    return PORT_BASE + PORT_STRIDE * port + Q_BASE + Q_STRIDE * prio + offset


def threshold_addrs(port, prio):
    """Registers that an admission decision of queue (port, prio) reads, by name."""
    return {
        "FLOOR": queue_reg(port, prio, Q_FLOOR),
        "ALPHA": queue_reg(port, prio, Q_ALPHA),
        "XOFF": queue_reg(port, prio, Q_XOFF),
        "XON": queue_reg(port, prio, Q_XON),
        "SHARED_POOL": SHARED_POOL,
        "HEADROOM": port_reg(port, P_HEADROOM),
    }


def port_stat(port, name):
    return PSTAT_BASE + PSTAT_STRIDE * port + 8 * PORT_STATS.index(name)


def pfc_rx_xoff_stat(port, prio):
    return port_stat(port, f"PFC_RX_XOFF{prio}")


def global_stat(name):
    return GSTAT_BASE + 8 * GLOBAL_STATS.index(name)


def drop_stat(qid, reason):
    return DSTAT_BASE + 0x20 * qid + 8 * DROP_REASONS.index(reason)


def dscp_map_reset(k):
    return sum(k << (3 * i) for i in range(8))


def reset_values(num_ports):
    """Reset value of every readable register of the tables, by address."""
    values = {
        ID: 0x4B500000 | num_ports,
        CTRL: 0x100,
        INT_STATUS: 0,
        INT_ENABLE: 0,
        TICK_DIV: 333,
        COMMIT: 0,
        SHARED_POOL: 0,
        CNP_INTERVAL: 50,
        WATCHDOG_TIME: 0,
        SLEEP_IDLE: 100,
        STRICT_MASK: 0,
        QP_ECN_MIN: 0x7FFF,
        QP_ECN_MAX: 0x7FFF,
        QP_ECN_SLOPE: 0,
        QP_INDEX: 0,
        QP_DATA_LO: 0,
        QP_DATA_HI: 0,
        QP_CMD: 0,
        BUF_USED: 0,
        CHARGED: 0,
        SHARED_USED: 0,
    }
    for prio in range(8):
        values[DRR_QUANTUM + 4 * prio] = 2048
    for port in range(num_ports):
        values[port_reg(port, P_CFG)] = 0
        values[port_reg(port, P_MAX_FRAME)] = 9216
        values[port_reg(port, P_MAC_LO)] = 0
        values[port_reg(port, P_MAC_HI)] = 0
        values[port_reg(port, P_PCP_MAP)] = 0xFAC688
        values[port_reg(port, P_PAUSE_QUANTA)] = 0xFFFF
        values[port_reg(port, P_REFRESH)] = 50000
        values[port_reg(port, P_HEADROOM)] = 0
        for k in range(8):
            values[port_reg(port, P_DSCP_MAP + 4 * k)] = dscp_map_reset(k)
        values[port_reg(port, P_PFC_RX_EN)] = 0
        values[port_reg(port, P_PFC_RX_RATE)] = PFC_RX_RATE_RESET[num_ports]
        values[port_reg(port, P_PFC_RX_LIMIT)] = 0
        values[port_reg(port, P_PFC_RX_PAUSE)] = 0
        values[port_reg(port, P_PFC_RX_STUCK)] = 0
        values[port_reg(port, P_TELEM)] = 0
        values[port_reg(port, P_CARVE)] = 0
        values[port_reg(port, P_CARVE_USED)] = 0
        for prio in range(8):
            values[queue_reg(port, prio, Q_FLOOR)] = 0
            values[queue_reg(port, prio, Q_ALPHA)] = 0
            values[queue_reg(port, prio, Q_XOFF)] = 0x7FFF
            values[queue_reg(port, prio, Q_XON)] = 0
            values[queue_reg(port, prio, Q_ECN_MIN)] = 0x7FFF
            values[queue_reg(port, prio, Q_ECN_MAX)] = 0x7FFF
            values[queue_reg(port, prio, Q_ECN_SLOPE)] = 0
    for port in range(num_ports):
        for index in range(len(PORT_STATS)):
            values[PSTAT_BASE + PSTAT_STRIDE * port + 8 * index] = 0
            values[PSTAT_BASE + PSTAT_STRIDE * port + 8 * index + 4] = 0
    for index in range(len(GLOBAL_STATS)):
        values[GSTAT_BASE + 8 * index] = 0
        values[GSTAT_BASE + 8 * index + 4] = 0
    for qid in range(8 * num_ports):
        for reason in range(len(DROP_REASONS)):
            values[DSTAT_BASE + 0x20 * qid + 8 * reason] = 0
            values[DSTAT_BASE + 0x20 * qid + 8 * reason + 4] = 0
    return values


# register widths, for the model's view of what a write stores
WRITE_MASKS = {
    CTRL: 0x10F,
    INT_ENABLE: 0x7F,
    TICK_DIV: 0xFFFF,
    SHARED_POOL: 0x7FFF,
    CNP_INTERVAL: 0x1FFF,
    WATCHDOG_TIME: 0xFFFF,
    SLEEP_IDLE: 0xFFFF,
    STRICT_MASK: 0xFF,
    QP_ECN_MIN: 0x7FFF,
    QP_ECN_MAX: 0x7FFF,
    QP_ECN_SLOPE: 0xFFFF,
    QP_INDEX: 0xFFF,
    QP_DATA_LO: 0xFFFFFFFF,
    QP_DATA_HI: 0xFFFFFFFF,
}
PORT_WRITE_MASKS = {
    P_CFG: 0xFF0F,
    P_MAX_FRAME: 0x3FFF,
    P_MAC_LO: 0xFFFFFFFF,
    P_MAC_HI: 0xFFFF,
    P_PCP_MAP: 0xFFFFFF,
    P_PAUSE_QUANTA: 0xFFFF,
    P_REFRESH: 0xFFFFF,
    P_HEADROOM: 0x7FFF,
    P_PFC_RX_EN: 0xFF,
    P_PFC_RX_RATE: 0x1FFFF,
    P_PFC_RX_LIMIT: 0xFFFF,
    P_TELEM: TELEM_EN,
    P_CARVE: 0x3FFF,
}
QUEUE_WRITE_MASKS = {
    Q_FLOOR: 0x7FFF,
    Q_ALPHA: 0xF,
    Q_XOFF: 0x7FFF,
    Q_XON: 0x7FFF,
    Q_ECN_MIN: 0x7FFF,
    Q_ECN_MAX: 0x7FFF,
    Q_ECN_SLOPE: 0xFFFF,
}
