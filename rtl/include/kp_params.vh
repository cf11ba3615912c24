// buffer geometry
localparam KP_CELL_BYTES = 64;
localparam KP_CELL_W = 512;
localparam KP_CELL_BYTES_W = 7;
localparam KP_BANKS = 8;
localparam KP_BANK_W = 3;
localparam KP_ROWS = 2048;
localparam KP_ROW_W = 11;
localparam KP_CELL_IDX_W = 14;
localparam KP_NUM_CELLS = 16384;
localparam KP_CNT_W = 15;
localparam KP_CARVE_W = 14;
localparam KP_ECC_LANES = 8;
localparam KP_BANK_WORD_W = 576;

// ports and priorities
localparam KP_MAX_PORTS = 4;
localparam KP_PORT_W = 2;
localparam KP_PRIOS = 8;
localparam KP_PRIO_W = 3;
localparam KP_QID_W = 5;

// packets
localparam KP_LEN_W = 14;
localparam KP_PKT_CELLS_W = 8;
localparam KP_MAX_FRAME = 9216;
localparam KP_MIN_FRAME = 64;
localparam KP_L3OFF_W = 5;

// queue pairs
localparam KP_QPN_W = 24;
localparam KP_QP_IDX_W = 12;
localparam KP_QP_TAG_W = 12;
localparam KP_QP_GEN_W = 4;
localparam KP_QP_ENTRIES = 4096;
localparam KP_QP_ENTRY_W = 64;

// queue-depth telemetry, depths in cells saturating at the field maximum
localparam KP_DEPTH_W = 14;
localparam [KP_DEPTH_W-1:0] KP_DEPTH_MAX = 14'h3FFF;

// time
localparam KP_TIME_W = 16;
localparam KP_CNP_TIME_W = 13;

// pfc reception
localparam KP_PAUSE_TIME_W = 16;
localparam KP_PFC_RX_RATE_W = 17;
localparam KP_PFC_RX_LIMIT_W = 16;
// one pause quantum, 512 bit times with 8 fraction bits
localparam KP_PFC_RX_QUANTUM = 131072;

// admission
localparam KP_PREADMIT_MARGIN = 256;
localparam KP_ALPHA_W = 4;
localparam KP_SLOPE_W = 16;
localparam KP_LFSR_W = 16;
localparam [15:0] KP_LFSR_POLY = 16'hB400;
localparam [15:0] KP_LFSR_SEED = 16'hACE1;

// host side
localparam KP_HOST_W = 512;
localparam KP_HOST_KEEP_W = 64;
localparam KP_CR_W = 48;
localparam KP_CNP_W = 32;

// registers
localparam KP_AXIL_ADDR_W = 16;
localparam KP_AXIL_DATA_W = 32;
