/*
 * Karpathos-TM register map for host software.
 *
 * Byte addresses on the 16-bit AXI4-Lite register port, 32-bit registers.
 * Registers marked shadowed take effect only after a write of 1 to COMMIT.
 * 64-bit counters: read the low word first, which latches the high word.
 */

#ifndef KP_REGS_H
#define KP_REGS_H

/* global registers */
#define KP_REG_ID 0x0000u
#define KP_REG_CTRL 0x0004u
#define KP_REG_STATUS 0x0008u
#define KP_REG_INT_STATUS 0x000Cu
#define KP_REG_INT_ENABLE 0x0010u
#define KP_REG_TICK_DIV 0x0014u
#define KP_REG_COMMIT 0x0018u
#define KP_REG_SHARED_POOL 0x001Cu
#define KP_REG_CNP_INTERVAL 0x0020u
#define KP_REG_WATCHDOG_TIME 0x0024u
#define KP_REG_SLEEP_IDLE 0x0028u
#define KP_REG_STRICT_MASK 0x002Cu
#define KP_REG_QP_ECN_MIN 0x0030u
#define KP_REG_QP_ECN_MAX 0x0034u
#define KP_REG_QP_ECN_SLOPE 0x0038u
#define KP_REG_DRR_QUANTUM(prio) (0x0040u + 4u * (prio))
#define KP_REG_QP_INDEX 0x0060u
#define KP_REG_QP_DATA_LO 0x0064u
#define KP_REG_QP_DATA_HI 0x0068u
#define KP_REG_QP_CMD 0x006Cu
#define KP_REG_TIME_US 0x0070u
#define KP_REG_BUF_USED 0x0074u
#define KP_REG_CHARGED 0x0078u
#define KP_REG_SHARED_USED 0x007Cu

/* port registers */
#define KP_REG_PORT_BASE 0x1000u
#define KP_REG_PORT_STRIDE 0x0400u
#define KP_REG_PORT(port) (KP_REG_PORT_BASE + KP_REG_PORT_STRIDE * (port))
#define KP_REG_P_CFG 0x0000u
#define KP_REG_P_MAX_FRAME 0x0004u
#define KP_REG_P_MAC_LO 0x0008u
#define KP_REG_P_MAC_HI 0x000Cu
#define KP_REG_P_PCP_MAP 0x0010u
#define KP_REG_P_PAUSE_QUANTA 0x0014u
#define KP_REG_P_REFRESH 0x0018u
#define KP_REG_P_HEADROOM 0x001Cu
#define KP_REG_P_DSCP_MAP(k) (0x0020u + 4u * (k))
#define KP_REG_P_PFC_RX_EN 0x0040u
#define KP_REG_P_PFC_RX_RATE 0x0044u
#define KP_REG_P_PFC_RX_LIMIT 0x0048u
#define KP_REG_P_PFC_RX_PAUSE 0x004Cu
#define KP_REG_P_PFC_RX_STUCK 0x0050u
#define KP_REG_P_TELEM 0x0054u
#define KP_REG_P_CARVE 0x0058u
#define KP_REG_P_CARVE_USED 0x005Cu

/* queue registers, all shadowed */
#define KP_REG_P_PRIO_BASE 0x0100u
#define KP_REG_P_PRIO_STRIDE 0x0020u
#define KP_REG_QUEUE(port, prio) (KP_REG_PORT(port) + KP_REG_P_PRIO_BASE + KP_REG_P_PRIO_STRIDE * (prio))
#define KP_REG_PP_FLOOR 0x0000u
#define KP_REG_PP_ALPHA 0x0004u
#define KP_REG_PP_XOFF 0x0008u
#define KP_REG_PP_XON 0x000Cu
#define KP_REG_PP_ECN_MIN 0x0010u
#define KP_REG_PP_ECN_MAX 0x0014u
#define KP_REG_PP_ECN_SLOPE 0x0018u

/* statistics */
#define KP_REG_PSTAT_BASE 0x2000u
#define KP_REG_PSTAT_STRIDE 0x0100u
#define KP_REG_GSTAT_BASE 0x2400u
#define KP_REG_DSTAT_BASE 0x3000u
#define KP_REG_PSTAT_LO(port, i) (KP_REG_PSTAT_BASE + KP_REG_PSTAT_STRIDE * (port) + 8u * (i))
#define KP_REG_PSTAT_HI(port, i) (KP_REG_PSTAT_LO(port, i) + 4u)
#define KP_REG_GSTAT_LO(i) (KP_REG_GSTAT_BASE + 8u * (i))
#define KP_REG_GSTAT_HI(i) (KP_REG_GSTAT_LO(i) + 4u)
#define KP_REG_DSTAT_LO(qid, reason) (KP_REG_DSTAT_BASE + 0x20u * (qid) + 8u * (reason))
#define KP_REG_DSTAT_HI(qid, reason) (KP_REG_DSTAT_LO(qid, reason) + 4u)
#define KP_QID(port, prio) (8u * (port) + (prio))

/* ID */
#define KP_ID_MAGIC_MASK 0xFFFFFF00u
#define KP_ID_MAGIC 0x4B500000u
#define KP_ID_PORTS_SHIFT 0
#define KP_ID_PORTS_MASK 0x000000FFu

/* CTRL */
#define KP_CTRL_PORT_EN_SHIFT 0
#define KP_CTRL_PORT_EN_MASK 0x0000000Fu
#define KP_CTRL_SLEEP_EN_SHIFT 8
#define KP_CTRL_SLEEP_EN_MASK 0x00000100u

/* STATUS */
#define KP_STATUS_QP_INIT_DONE_SHIFT 0
#define KP_STATUS_QP_INIT_DONE_MASK 0x00000001u
#define KP_STATUS_Q_STOPPED_SHIFT 1
#define KP_STATUS_Q_STOPPED_MASK 0x00000002u
#define KP_STATUS_BANK_AWAKE_SHIFT 8
#define KP_STATUS_BANK_AWAKE_MASK 0x0000FF00u
#define KP_STATUS_BANK_LIVE_SHIFT 16
#define KP_STATUS_BANK_LIVE_MASK 0x00FF0000u

/* INT_STATUS and INT_ENABLE */
#define KP_INT_LOSSLESS_DROP 0x00000001u
#define KP_INT_CR_UNDERFLOW 0x00000002u
#define KP_INT_ECC_UNCORRECTABLE 0x00000004u
#define KP_INT_NO_FREE_CELL 0x00000008u
#define KP_INT_STORM 0x00000010u
#define KP_INT_PARITY_FATAL 0x00000020u
#define KP_INT_PFC_RX_STUCK 0x00000040u
#define KP_INT_MASK 0x0000007Fu

/* single-field registers */
#define KP_TICK_DIV_MASK 0x0000FFFFu
#define KP_COMMIT_GO 0x00000001u
#define KP_CELLS_MASK 0x00007FFFu
#define KP_CNP_INTERVAL_MASK 0x00001FFFu
#define KP_WATCHDOG_TIME_MASK 0x0000FFFFu
#define KP_SLEEP_IDLE_MASK 0x0000FFFFu
#define KP_STRICT_MASK_MASK 0x000000FFu
#define KP_SLOPE_MASK 0x0000FFFFu
#define KP_DRR_QUANTUM_MASK 0x0000FFFFu
#define KP_QP_INDEX_MASK 0x00000FFFu
#define KP_TIME_US_MASK 0x0000FFFFu

/* QP_CMD */
#define KP_QP_CMD_READ 0x00000001u
#define KP_QP_CMD_WRITE 0x00000002u
#define KP_QP_CMD_BUSY 0x00000001u

/* QP entry in QP_DATA_HI:QP_DATA_LO */
#define KP_QE_VALID_SHIFT 0
#define KP_QE_TAG_SHIFT 1
#define KP_QE_TAG_MASK 0xFFFu
#define KP_QE_GEN_SHIFT 13
#define KP_QE_GEN_MASK 0xFu
#define KP_QE_OVR_EN_SHIFT 17
#define KP_QE_OVR_PRIO_SHIFT 18
#define KP_QE_OVR_PRIO_MASK 0x7u
#define KP_QE_LIMIT_SHIFT 21
#define KP_QE_LIMIT_MASK 0x3FFFu
#define KP_QE_OCC_SHIFT 35
#define KP_QE_OCC_MASK 0x7FFFu
#define KP_QE_CNP_RECENT_SHIFT 50
#define KP_QE_CNP_TIME_SHIFT 51
#define KP_QE_CNP_TIME_MASK 0x1FFFu

/* port CFG */
#define KP_P_CFG_TRUST_DSCP_SHIFT 0
#define KP_P_CFG_TRUST_DSCP_MASK 0x00000001u
#define KP_P_CFG_DEFAULT_PRIO_SHIFT 1
#define KP_P_CFG_DEFAULT_PRIO_MASK 0x0000000Eu
#define KP_P_CFG_LOSSLESS_SHIFT 8
#define KP_P_CFG_LOSSLESS_MASK 0x0000FF00u

/* other port fields */
#define KP_P_MAX_FRAME_MASK 0x00003FFFu
#define KP_P_MAC_HI_MASK 0x0000FFFFu
#define KP_P_PAUSE_QUANTA_MASK 0x0000FFFFu
#define KP_P_REFRESH_MASK 0x000FFFFFu
#define KP_P_MAP_FIELD_SHIFT(i) (3u * (i))
#define KP_P_MAP_FIELD_MASK(i) (0x7u << (3u * (i)))

/* pause reception, bit i of a mask for priority i */
#define KP_P_PFC_RX_PRIO(i) (1u << (i))
#define KP_P_PFC_RX_PRIO_MASK 0x000000FFu
#define KP_P_PFC_RX_RATE_MASK 0x0001FFFFu
#define KP_P_PFC_RX_RATE_FRAC_BITS 8
#define KP_P_PFC_RX_LIMIT_MASK 0x0000FFFFu

/* telemetry trailer: TELEM.EN per port; the trailer is a big-endian word in
 * bytes F to F + 3 of a packet whose host_tuser bit 93 is set */
#define KP_P_TELEM_EN 0x00000001u
#define KP_HOST_TUSER_TELEM_BIT 93
#define KP_TT_ENQ_DEPTH_SHIFT 14
#define KP_TT_DEQ_DEPTH_SHIFT 0
#define KP_TT_DEPTH_MASK 0x3FFFu

/* READ response carve: CARVE (shadowed) and CARVE_USED in cells; a carved
 * packet has a charged cell count of 0 in its host metadata */
#define KP_P_CARVE_MASK 0x00003FFFu
#define KP_BTH_OP_READ_RESP_FIRST 0x0Du
#define KP_BTH_OP_READ_RESP_ONLY 0x10u

/* queue fields */
#define KP_PP_ALPHA_MASK 0x0000000Fu

/* reset values */
#define KP_RST_CTRL 0x00000100u
#define KP_RST_TICK_DIV 333u
#define KP_RST_CNP_INTERVAL 50u
#define KP_RST_SLEEP_IDLE 100u
#define KP_RST_DRR_QUANTUM 2048u
#define KP_RST_QP_ECN_MIN 0x7FFFu
#define KP_RST_QP_ECN_MAX 0x7FFFu
#define KP_RST_MAX_FRAME 9216u
#define KP_RST_PCP_MAP 0x00FAC688u
#define KP_RST_PAUSE_QUANTA 0x0000FFFFu
#define KP_RST_REFRESH 50000u
#define KP_RST_PFC_RX_RATE_KP1 76800u
#define KP_RST_PFC_RX_RATE_KP4 19200u
#define KP_RST_DSCP_MAP(k) (0x00249249u * (k))
#define KP_RST_PP_XOFF 0x7FFFu
#define KP_RST_PP_ECN_MIN 0x7FFFu
#define KP_RST_PP_ECN_MAX 0x7FFFu

/* per-port counter index */
#define KP_PS_RX_FRAMES 0
#define KP_PS_DROP_RUNT 1
#define KP_PS_DROP_FCS 2
#define KP_PS_DROP_OVERSIZE 3
#define KP_PS_DISCARD_SYNC 4
#define KP_PS_DROP_IPCSUM 5
#define KP_PS_DROP_ICRC 6
#define KP_PS_DROP_LENGTH 7
#define KP_PS_DROP_UNKNOWN_QP 8
#define KP_PS_ADMIT 9
#define KP_PS_ECN_MARK 10
#define KP_PS_QP_LIMIT_MARK 11
#define KP_PS_CNP_REQ 12
#define KP_PS_CNP_DROP 13
#define KP_PS_PFC_XOFF_FRAMES 14
#define KP_PS_PFC_XON_FRAMES 15
#define KP_PS_DROP_OVERFLOW 16
#define KP_PS_DROP_OVERRUN 17
#define KP_PS_PFC_RX_FRAMES 18
#define KP_PS_CTRL_DISCARD 19
#define KP_PS_PFC_RX_XOFF(prio) (20 + (prio))
#define KP_PS_CARVE_ADMIT 28
#define KP_PS_CARVE_MISS 29
#define KP_PS_COUNT 30

/* global counter index */
#define KP_GS_HOST_PKTS 0
#define KP_GS_CR_UNKNOWN_QP 1
#define KP_GS_CR_GEN_MISMATCH 2
#define KP_GS_CR_UNDERFLOW 3
#define KP_GS_UNCH_GEN_MISMATCH 4
#define KP_GS_ECC_CORRECTED 5
#define KP_GS_ECC_UNCORRECTABLE 6
#define KP_GS_DROP_NO_FREE_CELL 7
#define KP_GS_STORM 8
#define KP_GS_DROP_OVERRUN 9
#define KP_GS_NUM 10

/* drop counter reason */
#define KP_DR_POOL 0
#define KP_DR_CAP 1
#define KP_DR_QPLIMIT 2
#define KP_DR_DROPMODE 3
#define KP_DR_COUNT 4

#endif
