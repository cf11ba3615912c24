// global registers
localparam [15:0] KP_REG_ID = 16'h0000;
localparam [15:0] KP_REG_CTRL = 16'h0004;
localparam [15:0] KP_REG_STATUS = 16'h0008;
localparam [15:0] KP_REG_INT_STATUS = 16'h000C;
localparam [15:0] KP_REG_INT_ENABLE = 16'h0010;
localparam [15:0] KP_REG_TICK_DIV = 16'h0014;
localparam [15:0] KP_REG_COMMIT = 16'h0018;
localparam [15:0] KP_REG_SHARED_POOL = 16'h001C;
localparam [15:0] KP_REG_CNP_INTERVAL = 16'h0020;
localparam [15:0] KP_REG_WATCHDOG_TIME = 16'h0024;
localparam [15:0] KP_REG_SLEEP_IDLE = 16'h0028;
localparam [15:0] KP_REG_STRICT_MASK = 16'h002C;
localparam [15:0] KP_REG_QP_ECN_MIN = 16'h0030;
localparam [15:0] KP_REG_QP_ECN_MAX = 16'h0034;
localparam [15:0] KP_REG_QP_ECN_SLOPE = 16'h0038;
localparam [15:0] KP_REG_DRR_QUANTUM = 16'h0040;
localparam [15:0] KP_REG_QP_INDEX = 16'h0060;
localparam [15:0] KP_REG_QP_DATA_LO = 16'h0064;
localparam [15:0] KP_REG_QP_DATA_HI = 16'h0068;
localparam [15:0] KP_REG_QP_CMD = 16'h006C;
localparam [15:0] KP_REG_TIME_US = 16'h0070;
localparam [15:0] KP_REG_BUF_USED = 16'h0074;
localparam [15:0] KP_REG_CHARGED = 16'h0078;
localparam [15:0] KP_REG_SHARED_USED = 16'h007C;

// per-port block, port p at KP_REG_PORT_BASE + p * KP_REG_PORT_STRIDE
localparam [15:0] KP_REG_PORT_BASE = 16'h1000;
localparam [15:0] KP_REG_PORT_STRIDE = 16'h0400;
localparam [15:0] KP_REG_P_CFG = 16'h0000;
localparam [15:0] KP_REG_P_MAX_FRAME = 16'h0004;
localparam [15:0] KP_REG_P_MAC_LO = 16'h0008;
localparam [15:0] KP_REG_P_MAC_HI = 16'h000C;
localparam [15:0] KP_REG_P_PCP_MAP = 16'h0010;
localparam [15:0] KP_REG_P_PAUSE_QUANTA = 16'h0014;
localparam [15:0] KP_REG_P_REFRESH = 16'h0018;
localparam [15:0] KP_REG_P_HEADROOM = 16'h001C;
localparam [15:0] KP_REG_P_DSCP_MAP = 16'h0020;
localparam [15:0] KP_REG_P_PFC_RX_EN = 16'h0040;
localparam [15:0] KP_REG_P_PFC_RX_RATE = 16'h0044;
localparam [15:0] KP_REG_P_PFC_RX_LIMIT = 16'h0048;
localparam [15:0] KP_REG_P_PFC_RX_PAUSE = 16'h004C;
localparam [15:0] KP_REG_P_PFC_RX_STUCK = 16'h0050;
localparam [15:0] KP_REG_P_TELEM = 16'h0054;
localparam [15:0] KP_REG_P_CARVE = 16'h0058;
localparam [15:0] KP_REG_P_CARVE_USED = 16'h005C;
localparam [15:0] KP_REG_P_PRIO_BASE = 16'h0100;
localparam [15:0] KP_REG_P_PRIO_STRIDE = 16'h0020;
localparam [15:0] KP_REG_PP_FLOOR = 16'h0000;
localparam [15:0] KP_REG_PP_ALPHA = 16'h0004;
localparam [15:0] KP_REG_PP_XOFF = 16'h0008;
localparam [15:0] KP_REG_PP_XON = 16'h000C;
localparam [15:0] KP_REG_PP_ECN_MIN = 16'h0010;
localparam [15:0] KP_REG_PP_ECN_MAX = 16'h0014;
localparam [15:0] KP_REG_PP_ECN_SLOPE = 16'h0018;

// statistics
localparam [15:0] KP_REG_PSTAT_BASE = 16'h2000;
localparam [15:0] KP_REG_PSTAT_STRIDE = 16'h0100;
localparam [15:0] KP_REG_GSTAT_BASE = 16'h2400;
localparam [15:0] KP_REG_DSTAT_BASE = 16'h3000;

// reset values
localparam [31:0] KP_RST_TICK_DIV = 32'd333;
localparam [31:0] KP_RST_CNP_INTERVAL = 32'd50;
localparam [31:0] KP_RST_SLEEP_IDLE = 32'd100;
localparam [31:0] KP_RST_DRR_QUANTUM = 32'd2048;
localparam [31:0] KP_RST_MAX_FRAME = 32'd9216;
localparam [31:0] KP_RST_PCP_MAP = 32'h00FAC688;
localparam [31:0] KP_RST_PAUSE_QUANTA = 32'h0000FFFF;
localparam [31:0] KP_RST_REFRESH = 32'd50000;
localparam [31:0] KP_RST_THRESH_MAX = 32'h00007FFF;
localparam [31:0] KP_RST_PFC_RX_RATE_KP1 = 32'd76800;
localparam [31:0] KP_RST_PFC_RX_RATE_KP4 = 32'd19200;
