// per-port statistics, event index within a port's group
localparam KP_PS_RX_FRAMES = 0;
localparam KP_PS_DROP_RUNT = 1;
localparam KP_PS_DROP_FCS = 2;
localparam KP_PS_DROP_OVERSIZE = 3;
localparam KP_PS_DISCARD_SYNC = 4;
localparam KP_PS_DROP_IPCSUM = 5;
localparam KP_PS_DROP_ICRC = 6;
localparam KP_PS_DROP_LENGTH = 7;
localparam KP_PS_DROP_UNKNOWN_QP = 8;
localparam KP_PS_ADMIT = 9;
localparam KP_PS_ECN_MARK = 10;
localparam KP_PS_QP_LIMIT_MARK = 11;
localparam KP_PS_CNP_REQ = 12;
localparam KP_PS_CNP_DROP = 13;
localparam KP_PS_PFC_XOFF_FRAMES = 14;
localparam KP_PS_PFC_XON_FRAMES = 15;
localparam KP_PS_DROP_OVERFLOW = 16;
localparam KP_PS_DROP_OVERRUN = 17;
localparam KP_PS_PFC_RX_FRAMES = 18;
localparam KP_PS_CTRL_DISCARD = 19;
localparam KP_PS_PFC_RX_XOFF = 20;
localparam KP_PS_CARVE_ADMIT = 28;
localparam KP_PS_CARVE_MISS = 29;
localparam KP_PS_COUNT = 30;

// unit event widths per port, the ingress overflow last in its group
localparam KP_IG_EV_W = 6;
localparam KP_IG_EV_OVERFLOW = 5;
localparam KP_IC_EV_W = 3;
localparam KP_AD_EV_W = 6;
localparam KP_PF_EV_W = 2;
// carve events per port, from the admission decision
localparam KP_AD_CARVE_EV_W = 2;
localparam KP_AD_CARVE_EV_ADMIT = 0;
localparam KP_AD_CARVE_EV_MISS = 1;

// global statistics
localparam KP_GS_HOST_PKTS = 0;
localparam KP_GS_CR_UNKNOWN_QP = 1;
localparam KP_GS_CR_GEN_MISMATCH = 2;
localparam KP_GS_CR_UNDERFLOW = 3;
localparam KP_GS_UNCH_GEN_MISMATCH = 4;
localparam KP_GS_ECC_CORRECTED = 5;
localparam KP_GS_ECC_UNCORRECTABLE = 6;
localparam KP_GS_DROP_NO_FREE_CELL = 7;
localparam KP_GS_STORM = 8;
localparam KP_GS_DROP_OVERRUN = 9;
localparam KP_GS_COUNT = 16;

// admission global events, the counters from CR_UNKNOWN_QP on, then DROP_OVERRUN
localparam KP_AD_GEV_W = 5;
localparam KP_AD_GEV_OVERRUN = 4;

// interrupt causes
localparam KP_INT_LOSSLESS_DROP = 0;
localparam KP_INT_CR_UNDERFLOW = 1;
localparam KP_INT_ECC_UNCORRECTABLE = 2;
localparam KP_INT_NO_FREE_CELL = 3;
localparam KP_INT_STORM = 4;
localparam KP_INT_PARITY_FATAL = 5;
localparam KP_INT_PFC_RX_STUCK = 6;
localparam KP_INT_COUNT = 7;
