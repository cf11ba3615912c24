module kp_csr_regs (
    clk,
    rst_n,
    scan_en,
    wr_valid,
    wr_global,
    wr_port,
    wr_queue,
    wr_word,
    wr_port_idx,
    wr_prio,
    wr_data,
    wr_strb,
    rd_global,
    rd_port,
    rd_queue,
    rd_word,
    rd_port_idx,
    rd_prio,
    cfg_rdata,
    int_status,
    int_enable,
    int_clear,
    tick_div,
    status_init_done,
    status_stopped,
    status_bank_awake,
    status_bank_live,
    now_us,
    used_cells,
    charged_cells,
    shared_total,
    carve_port_used,
    qc_reg_ready,
    qc_reg_rsp_valid,
    qc_reg_rsp_data,
    cs_qp_req_valid,
    cs_qp_req_write,
    cs_qp_req_idx,
    cs_qp_req_data,
    qp_busy,
    cs_port_en,
    cs_max_frame,
    cs_trust_dscp,
    cs_default_prio,
    cs_pcp_map,
    cs_dscp_map,
    cs_lossless_mask,
    cs_mac_addr,
    cs_mac_set,
    cs_pause_quanta,
    cs_refresh,
    cs_headroom,
    cs_carve,
    cs_floor,
    cs_floor_next,
    cs_alpha,
    cs_xoff,
    cs_xon,
    cs_ecn_min,
    cs_ecn_max,
    cs_ecn_slope,
    cs_shared_pool,
    cs_qp_ecn_min,
    cs_qp_ecn_max,
    cs_qp_ecn_slope,
    cs_cnp_interval,
    cs_wd_time,
    cs_sleep_idle,
    cs_sleep_en,
    cs_strict_mask,
    cs_drr_quantum,
    pr_pause,
    pr_stuck,
    cs_pfc_rx_en,
    cs_pfc_rx_rate,
    cs_pfc_rx_limit,
    cs_telem_en
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_regs.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam DATA_W = KP_AXIL_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam REFRESH_W = 20;
  localparam TICK_W = 16;
  localparam PCP_MAP_W = KP_PRIOS * KP_PRIO_W;
  localparam DSCP_REGS = 8;
  localparam [KP_PFC_RX_RATE_W-1:0] PFC_RX_RATE_RST = (NUM_PORTS == 1) ?
      KP_RST_PFC_RX_RATE_KP1[KP_PFC_RX_RATE_W-1:0] : KP_RST_PFC_RX_RATE_KP4[KP_PFC_RX_RATE_W-1:0];
  localparam [DATA_W-1:0] ID_VALUE = 32'h4B50_0000 | NUM_PORTS;
  localparam [1:0] QP_CMD_READ = 2'd1;
  localparam [1:0] QP_CMD_WRITE = 2'd2;

  // global word indices
  localparam [4:0] W_ID = KP_REG_ID[6:2];
  localparam [4:0] W_CTRL = KP_REG_CTRL[6:2];
  localparam [4:0] W_STATUS = KP_REG_STATUS[6:2];
  localparam [4:0] W_INT_STATUS = KP_REG_INT_STATUS[6:2];
  localparam [4:0] W_INT_ENABLE = KP_REG_INT_ENABLE[6:2];
  localparam [4:0] W_TICK_DIV = KP_REG_TICK_DIV[6:2];
  localparam [4:0] W_COMMIT = KP_REG_COMMIT[6:2];
  localparam [4:0] W_SHARED_POOL = KP_REG_SHARED_POOL[6:2];
  localparam [4:0] W_CNP_INTERVAL = KP_REG_CNP_INTERVAL[6:2];
  localparam [4:0] W_WATCHDOG_TIME = KP_REG_WATCHDOG_TIME[6:2];
  localparam [4:0] W_SLEEP_IDLE = KP_REG_SLEEP_IDLE[6:2];
  localparam [4:0] W_STRICT_MASK = KP_REG_STRICT_MASK[6:2];
  localparam [4:0] W_QP_ECN_MIN = KP_REG_QP_ECN_MIN[6:2];
  localparam [4:0] W_QP_ECN_MAX = KP_REG_QP_ECN_MAX[6:2];
  localparam [4:0] W_QP_ECN_SLOPE = KP_REG_QP_ECN_SLOPE[6:2];
  localparam [4:0] W_DRR_QUANTUM = KP_REG_DRR_QUANTUM[6:2];
  localparam [4:0] W_QP_INDEX = KP_REG_QP_INDEX[6:2];
  localparam [4:0] W_QP_DATA_LO = KP_REG_QP_DATA_LO[6:2];
  localparam [4:0] W_QP_DATA_HI = KP_REG_QP_DATA_HI[6:2];
  localparam [4:0] W_QP_CMD = KP_REG_QP_CMD[6:2];
  localparam [4:0] W_TIME_US = KP_REG_TIME_US[6:2];
  localparam [4:0] W_BUF_USED = KP_REG_BUF_USED[6:2];
  localparam [4:0] W_CHARGED = KP_REG_CHARGED[6:2];
  localparam [4:0] W_SHARED_USED = KP_REG_SHARED_USED[6:2];

  // port and queue word indices
  localparam [4:0] P_CFG = KP_REG_P_CFG[6:2];
  localparam [4:0] P_MAX_FRAME = KP_REG_P_MAX_FRAME[6:2];
  localparam [KP_LEN_W-1:0] MAX_FRAME_HI = 14'd16320;
  localparam [KP_LEN_W-1:0] MAX_FRAME_LO = 14'd64;
  localparam [4:0] P_MAC_LO = KP_REG_P_MAC_LO[6:2];
  localparam [4:0] P_MAC_HI = KP_REG_P_MAC_HI[6:2];
  localparam [4:0] P_PCP_MAP = KP_REG_P_PCP_MAP[6:2];
  localparam [4:0] P_PAUSE_QUANTA = KP_REG_P_PAUSE_QUANTA[6:2];
  localparam [4:0] P_REFRESH = KP_REG_P_REFRESH[6:2];
  localparam [4:0] P_HEADROOM = KP_REG_P_HEADROOM[6:2];
  localparam [4:0] P_DSCP_MAP = KP_REG_P_DSCP_MAP[6:2];
  localparam [4:0] P_PFC_RX_EN = KP_REG_P_PFC_RX_EN[6:2];
  localparam [4:0] P_PFC_RX_RATE = KP_REG_P_PFC_RX_RATE[6:2];
  localparam [4:0] P_PFC_RX_LIMIT = KP_REG_P_PFC_RX_LIMIT[6:2];
  localparam [4:0] P_PFC_RX_PAUSE = KP_REG_P_PFC_RX_PAUSE[6:2];
  localparam [4:0] P_PFC_RX_STUCK = KP_REG_P_PFC_RX_STUCK[6:2];
  localparam [4:0] P_TELEM = KP_REG_P_TELEM[6:2];
  localparam [4:0] P_CARVE = KP_REG_P_CARVE[6:2];
  localparam [4:0] P_CARVE_USED = KP_REG_P_CARVE_USED[6:2];
  localparam [2:0] Q_FLOOR = KP_REG_PP_FLOOR[4:2];
  localparam [2:0] Q_ALPHA = KP_REG_PP_ALPHA[4:2];
  localparam [2:0] Q_XOFF = KP_REG_PP_XOFF[4:2];
  localparam [2:0] Q_XON = KP_REG_PP_XON[4:2];
  localparam [2:0] Q_ECN_MIN = KP_REG_PP_ECN_MIN[4:2];
  localparam [2:0] Q_ECN_MAX = KP_REG_PP_ECN_MAX[4:2];
  localparam [2:0] Q_ECN_SLOPE = KP_REG_PP_ECN_SLOPE[4:2];

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire wr_valid;
  input wire wr_global;
  input wire wr_port;
  input wire wr_queue;
  input wire [4:0] wr_word;
  input wire [KP_PORT_W-1:0] wr_port_idx;
  input wire [KP_PRIO_W-1:0] wr_prio;
  input wire [DATA_W-1:0] wr_data;
  input wire [STRB_W-1:0] wr_strb;
  input wire rd_global;
  input wire rd_port;
  input wire rd_queue;
  input wire [4:0] rd_word;
  input wire [KP_PORT_W-1:0] rd_port_idx;
  input wire [KP_PRIO_W-1:0] rd_prio;
  output reg [DATA_W-1:0] cfg_rdata;
  input wire [KP_INT_COUNT-1:0] int_status;
  output wire [KP_INT_COUNT-1:0] int_enable;
  output wire [KP_INT_COUNT-1:0] int_clear;
  output wire [TICK_W-1:0] tick_div;
  input wire status_init_done;
  input wire status_stopped;
  input wire [KP_BANKS-1:0] status_bank_awake;
  input wire [KP_BANKS-1:0] status_bank_live;
  input wire [KP_TIME_W-1:0] now_us;
  input wire [KP_CNT_W-1:0] used_cells;
  input wire [KP_CNT_W-1:0] charged_cells;
  input wire [KP_CNT_W-1:0] shared_total;
  // a port's carve usage never exceeds the largest CARVE, so its top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_PORTS*KP_CNT_W-1:0] carve_port_used;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire qc_reg_ready;
  input wire qc_reg_rsp_valid;
  input wire [KP_QP_ENTRY_W-1:0] qc_reg_rsp_data;
  output wire cs_qp_req_valid;
  output wire cs_qp_req_write;
  output wire [KP_QP_IDX_W-1:0] cs_qp_req_idx;
  output wire [KP_QP_ENTRY_W-1:0] cs_qp_req_data;
  output wire qp_busy;
  output wire [NUM_PORTS-1:0] cs_port_en;
  output wire [NUM_PORTS*KP_LEN_W-1:0] cs_max_frame;
  output wire [NUM_PORTS-1:0] cs_trust_dscp;
  output wire [NUM_PORTS*KP_PRIO_W-1:0] cs_default_prio;
  output wire [NUM_PORTS*PCP_MAP_W-1:0] cs_pcp_map;
  output wire [NUM_PORTS*64*KP_PRIO_W-1:0] cs_dscp_map;
  output wire [NUM_PORTS*KP_PRIOS-1:0] cs_lossless_mask;
  output wire [NUM_PORTS*48-1:0] cs_mac_addr;
  output wire [NUM_PORTS-1:0] cs_mac_set;
  output wire [NUM_PORTS*16-1:0] cs_pause_quanta;
  output wire [NUM_PORTS*REFRESH_W-1:0] cs_refresh;
  output wire [NUM_PORTS*KP_CNT_W-1:0] cs_headroom;
  output wire [NUM_PORTS*KP_CNT_W-1:0] cs_carve;
  output wire [NQ*KP_CNT_W-1:0] cs_floor;
  output wire [NQ*KP_CNT_W-1:0] cs_floor_next;
  output wire [NQ*KP_ALPHA_W-1:0] cs_alpha;
  output wire [NQ*KP_CNT_W-1:0] cs_xoff;
  output wire [NQ*KP_CNT_W-1:0] cs_xon;
  output wire [NQ*KP_CNT_W-1:0] cs_ecn_min;
  output wire [NQ*KP_CNT_W-1:0] cs_ecn_max;
  output wire [NQ*KP_SLOPE_W-1:0] cs_ecn_slope;
  output wire [KP_CNT_W-1:0] cs_shared_pool;
  output wire [KP_CNT_W-1:0] cs_qp_ecn_min;
  output wire [KP_CNT_W-1:0] cs_qp_ecn_max;
  output wire [KP_SLOPE_W-1:0] cs_qp_ecn_slope;
  output wire [KP_CNP_TIME_W-1:0] cs_cnp_interval;
  output wire [KP_TIME_W-1:0] cs_wd_time;
  output wire [KP_TIME_W-1:0] cs_sleep_idle;
  output wire cs_sleep_en;
  output wire [KP_PRIOS-1:0] cs_strict_mask;
  output wire [KP_PRIOS*16-1:0] cs_drr_quantum;
  input wire [NUM_PORTS*KP_PRIOS-1:0] pr_pause;
  input wire [NUM_PORTS*KP_PRIOS-1:0] pr_stuck;
  output wire [NUM_PORTS*KP_PRIOS-1:0] cs_pfc_rx_en;
  output wire [NUM_PORTS*KP_PFC_RX_RATE_W-1:0] cs_pfc_rx_rate;
  output wire [NUM_PORTS*KP_PFC_RX_LIMIT_W-1:0] cs_pfc_rx_limit;
  output wire [NUM_PORTS-1:0] cs_telem_en;

  // byte lanes of a write
  wire [DATA_W-1:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  wire [DATA_W-1:0] wr_keep = ~wr_mask;
  wire [DATA_W-1:0] wr_set = wr_data & wr_mask;

  wire global_write = wr_valid && wr_global;
  wire commit = global_write && (wr_word == W_COMMIT) && wr_strb[0] && wr_data[0];

  // global configuration
  wire global_clk;

  kp_clock_gate u_global_gate (
      .clk(clk),
      .gate_en(global_write),
      .test_en(scan_en),
      .gate_clk(global_clk)
  );

  reg [KP_MAX_PORTS-1:0] port_en_q;
  reg sleep_en_q;
  reg [KP_INT_COUNT-1:0] int_enable_q;
  reg [TICK_W-1:0] tick_div_q;
  reg [KP_CNT_W-1:0] shared_pool_sh_q;
  reg [KP_CNP_TIME_W-1:0] cnp_interval_q;
  reg [KP_TIME_W-1:0] wd_time_q;
  reg [KP_TIME_W-1:0] sleep_idle_q;
  reg [KP_PRIOS-1:0] strict_mask_q;
  reg [KP_CNT_W-1:0] qp_ecn_min_sh_q;
  reg [KP_CNT_W-1:0] qp_ecn_max_sh_q;
  reg [KP_SLOPE_W-1:0] qp_ecn_slope_sh_q;
  reg [KP_PRIOS*16-1:0] drr_quantum_q;
  reg [KP_QP_IDX_W-1:0] qp_index_q;

  wire [DATA_W-1:0] ctrl_value = {23'd0, sleep_en_q, 4'd0, port_en_q};
  integer k;

  always @(posedge global_clk or negedge rst_n) begin
    if (!rst_n) begin
      port_en_q <= {KP_MAX_PORTS{1'b0}};
      sleep_en_q <= 1'b1;
      int_enable_q <= {KP_INT_COUNT{1'b0}};
      tick_div_q <= KP_RST_TICK_DIV[TICK_W-1:0];
      shared_pool_sh_q <= {KP_CNT_W{1'b0}};
      cnp_interval_q <= KP_RST_CNP_INTERVAL[KP_CNP_TIME_W-1:0];
      wd_time_q <= {KP_TIME_W{1'b0}};
      sleep_idle_q <= KP_RST_SLEEP_IDLE[KP_TIME_W-1:0];
      strict_mask_q <= {KP_PRIOS{1'b0}};
      qp_ecn_min_sh_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
      qp_ecn_max_sh_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
      qp_ecn_slope_sh_q <= {KP_SLOPE_W{1'b0}};
      for (k = 0; k < KP_PRIOS; k = k + 1) begin
        drr_quantum_q[k*16+:16] <= KP_RST_DRR_QUANTUM[15:0];
      end
      qp_index_q <= {KP_QP_IDX_W{1'b0}};
    end else begin
      case (wr_word)
        W_CTRL: begin
          port_en_q  <= (port_en_q & wr_keep[KP_MAX_PORTS-1:0]) | wr_set[KP_MAX_PORTS-1:0];
          sleep_en_q <= (sleep_en_q & wr_keep[8]) | wr_set[8];
        end
        W_INT_ENABLE:
        int_enable_q <= (int_enable_q & wr_keep[KP_INT_COUNT-1:0]) | wr_set[KP_INT_COUNT-1:0];
        W_TICK_DIV: tick_div_q <= (tick_div_q & wr_keep[TICK_W-1:0]) | wr_set[TICK_W-1:0];
        W_SHARED_POOL:
        shared_pool_sh_q <= (shared_pool_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
        W_CNP_INTERVAL:
        cnp_interval_q <= (cnp_interval_q & wr_keep[KP_CNP_TIME_W-1:0]) | wr_set[KP_CNP_TIME_W-1:0];
        W_WATCHDOG_TIME: wd_time_q <= (wd_time_q & wr_keep[KP_TIME_W-1:0]) | wr_set[KP_TIME_W-1:0];
        W_SLEEP_IDLE:
        sleep_idle_q <= (sleep_idle_q & wr_keep[KP_TIME_W-1:0]) | wr_set[KP_TIME_W-1:0];
        W_STRICT_MASK:
        strict_mask_q <= (strict_mask_q & wr_keep[KP_PRIOS-1:0]) | wr_set[KP_PRIOS-1:0];
        W_QP_ECN_MIN:
        qp_ecn_min_sh_q <= (qp_ecn_min_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
        W_QP_ECN_MAX:
        qp_ecn_max_sh_q <= (qp_ecn_max_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
        W_QP_ECN_SLOPE:
        qp_ecn_slope_sh_q <= (qp_ecn_slope_sh_q & wr_keep[KP_SLOPE_W-1:0]) | wr_set[KP_SLOPE_W-1:0];
        W_QP_INDEX: qp_index_q <= (qp_index_q & wr_keep[KP_QP_IDX_W-1:0]) | wr_set[KP_QP_IDX_W-1:0];
        default: begin
          for (k = 0; k < KP_PRIOS; k = k + 1) begin
            if (wr_word == W_DRR_QUANTUM + k[4:0]) begin
              drr_quantum_q[k*16+:16] <= (drr_quantum_q[k*16+:16] & wr_keep[16-1:0]) | wr_set[16-1:0];
            end
          end
        end
      endcase
    end
  end

  // qp command
  reg qp_busy_q;
  reg qp_req_valid_q;
  reg qp_req_write_q;
  reg qp_read_q;
  reg [KP_QP_IDX_W-1:0] qp_req_idx_q;
  reg [KP_QP_ENTRY_W-1:0] qp_data_q;

  wire [1:0] qp_cmd = wr_data[1:0];
  wire qp_start = global_write && (wr_word == W_QP_CMD) && wr_strb[0] && !qp_busy_q &&
      ((qp_cmd == QP_CMD_READ) || (qp_cmd == QP_CMD_WRITE));
  wire qp_done = qp_busy_q && !qp_req_valid_q && qc_reg_rsp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_busy_q <= 1'b0;
      qp_req_valid_q <= 1'b0;
      qp_req_write_q <= 1'b0;
      qp_read_q <= 1'b0;
      qp_req_idx_q <= {KP_QP_IDX_W{1'b0}};
    end else begin
      if (qp_start) begin
        qp_busy_q <= 1'b1;
        qp_req_valid_q <= 1'b1;
        qp_req_write_q <= qp_cmd == QP_CMD_WRITE;
        qp_read_q <= qp_cmd == QP_CMD_READ;
        qp_req_idx_q <= qp_index_q;
      end else begin
        if (qp_req_valid_q && qc_reg_ready) begin
          qp_req_valid_q <= 1'b0;
        end
        if (qp_done) begin
          qp_busy_q <= 1'b0;
        end
      end
    end
  end

  // the entry buffer drives the request directly, so writes to it are dropped while a command is open
  wire qp_data_write = global_write && !qp_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_data_q <= {KP_QP_ENTRY_W{1'b0}};
    end else if (qp_done && qp_read_q) begin
      qp_data_q <= qc_reg_rsp_data;
    end else if (qp_data_write && (wr_word == W_QP_DATA_LO)) begin
      qp_data_q[31:0] <= (qp_data_q[31:0] & wr_keep) | wr_set;
    end else if (qp_data_write && (wr_word == W_QP_DATA_HI)) begin
      qp_data_q[63:32] <= (qp_data_q[63:32] & wr_keep) | wr_set;
    end
  end

  // commit schedule
  // The active set is loaded at the end of the cycle after the COMMIT write,
  // when the write response holds off any other write, so the shadows are
  // still those the COMMIT found. Admission reads the shared pool a stage
  // later than the rest of the set, so the pool is moved there one cycle
  // later again, and a header event sees one whole set in both stages.
  reg commit_q;
  reg commit_pool_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_pool_q <= 1'b0;
    end else begin
      commit_q <= commit;
      commit_pool_q <= commit_q;
    end
  end

  // active copies of the global shadowed registers
  wire active_clk;

  kp_clock_gate u_active_gate (
      .clk(clk),
      .gate_en(commit_q),
      .test_en(scan_en),
      .gate_clk(active_clk)
  );

  reg [  KP_CNT_W-1:0] shared_pool_q;
  reg [  KP_CNT_W-1:0] qp_ecn_min_q;
  reg [  KP_CNT_W-1:0] qp_ecn_max_q;
  reg [KP_SLOPE_W-1:0] qp_ecn_slope_q;

  always @(posedge active_clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_pool_q  <= {KP_CNT_W{1'b0}};
      qp_ecn_min_q   <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
      qp_ecn_max_q   <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
      qp_ecn_slope_q <= {KP_SLOPE_W{1'b0}};
    end else begin
      shared_pool_q  <= shared_pool_sh_q;
      qp_ecn_min_q   <= qp_ecn_min_sh_q;
      qp_ecn_max_q   <= qp_ecn_max_sh_q;
      qp_ecn_slope_q <= qp_ecn_slope_sh_q;
    end
  end

  // shared pool of the decision stage
  wire pool_clk;
  reg [KP_CNT_W-1:0] shared_pool_s2_q;

  kp_clock_gate u_pool_gate (
      .clk(clk),
      .gate_en(commit_pool_q),
      .test_en(scan_en),
      .gate_clk(pool_clk)
  );

  always @(posedge pool_clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_pool_s2_q <= {KP_CNT_W{1'b0}};
    end else begin
      shared_pool_s2_q <= shared_pool_q;
    end
  end

  // per-port registers
  wire [NUM_PORTS*DATA_W-1:0] port_rdata;
  wire [NQ-1:0] stuck_status;
  wire [NQ*DATA_W-1:0] queue_rdata;
  wire [NUM_PORTS*KP_CARVE_W-1:0] carve_shadow;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      localparam [KP_PORT_W-1:0] PORT = p;
      wire port_write = wr_valid && wr_port && (wr_port_idx == PORT);
      wire port_clk;

      kp_clock_gate u_port_gate (
          .clk(clk),
          .gate_en(port_write),
          .test_en(scan_en),
          .gate_clk(port_clk)
      );

      reg trust_dscp_q;
      reg [KP_PRIO_W-1:0] default_prio_q;
      reg [KP_PRIOS-1:0] lossless_q;
      reg [KP_LEN_W-1:0] max_frame_q;

      // the limit is kept within one to 255 cells, so every cell count fits 8 bits
      wire [KP_LEN_W-1:0] max_frame_raw = (max_frame_q & wr_keep[KP_LEN_W-1:0]) | wr_set[KP_LEN_W-1:0];
      wire [KP_LEN_W-1:0] max_frame_clamp = (max_frame_raw > MAX_FRAME_HI) ? MAX_FRAME_HI :
          (max_frame_raw < MAX_FRAME_LO) ? MAX_FRAME_LO : max_frame_raw;
      reg [47:0] mac_addr_q;
      reg mac_set_q;
      reg [PCP_MAP_W-1:0] pcp_map_q;
      reg [15:0] pause_quanta_q;
      reg [REFRESH_W-1:0] refresh_q;
      reg [KP_CNT_W-1:0] headroom_sh_q;
      reg [KP_CNT_W-1:0] headroom_q;
      reg [KP_CARVE_W-1:0] carve_sh_q;
      reg [KP_CARVE_W-1:0] carve_q;
      reg [DSCP_REGS*PCP_MAP_W-1:0] dscp_map_q;
      reg [KP_PRIOS-1:0] pfc_rx_en_q;
      reg [KP_PFC_RX_RATE_W-1:0] pfc_rx_rate_q;
      reg [KP_PFC_RX_LIMIT_W-1:0] pfc_rx_limit_q;
      reg telem_en_q;

      // a rate of zero would stop the pause timers, so it is stored as one
      wire [KP_PFC_RX_RATE_W-1:0] pfc_rx_rate_raw = (pfc_rx_rate_q & wr_keep[KP_PFC_RX_RATE_W-1:0]) |
          wr_set[KP_PFC_RX_RATE_W-1:0];
      wire [KP_PFC_RX_RATE_W-1:0] pfc_rx_rate_min = (pfc_rx_rate_raw == {KP_PFC_RX_RATE_W{1'b0}}) ?
          {{(KP_PFC_RX_RATE_W - 1) {1'b0}}, 1'b1} : pfc_rx_rate_raw;

      // the nonzero flag is formed from the written value, to move at the same edge as the address
      wire [31:0] mac_lo_next = (mac_addr_q[31:0] & wr_keep) | wr_set;
      wire [15:0] mac_hi_next = (mac_addr_q[47:32] & wr_keep[16-1:0]) | wr_set[16-1:0];

      wire [DATA_W-1:0] cfg_value = {16'd0, lossless_q, 4'd0, default_prio_q, trust_dscp_q};
      integer d;
      integer i;

      always @(posedge port_clk or negedge rst_n) begin
        if (!rst_n) begin
          trust_dscp_q <= 1'b0;
          default_prio_q <= {KP_PRIO_W{1'b0}};
          lossless_q <= {KP_PRIOS{1'b0}};
          max_frame_q <= KP_RST_MAX_FRAME[KP_LEN_W-1:0];
          mac_addr_q <= 48'd0;
          mac_set_q <= 1'b0;
          pcp_map_q <= KP_RST_PCP_MAP[PCP_MAP_W-1:0];
          pause_quanta_q <= KP_RST_PAUSE_QUANTA[15:0];
          refresh_q <= KP_RST_REFRESH[REFRESH_W-1:0];
          headroom_sh_q <= {KP_CNT_W{1'b0}};
          carve_sh_q <= {KP_CARVE_W{1'b0}};
          pfc_rx_en_q <= {KP_PRIOS{1'b0}};
          pfc_rx_rate_q <= PFC_RX_RATE_RST;
          pfc_rx_limit_q <= {KP_PFC_RX_LIMIT_W{1'b0}};
          telem_en_q <= 1'b0;
          for (d = 0; d < DSCP_REGS; d = d + 1) begin
            for (i = 0; i < KP_PRIOS; i = i + 1) begin
              dscp_map_q[d*PCP_MAP_W+i*KP_PRIO_W+:KP_PRIO_W] <= d[KP_PRIO_W-1:0];
            end
          end
        end else begin
          case (wr_word)
            P_CFG: begin
              trust_dscp_q <= (trust_dscp_q & wr_keep[0]) | wr_set[0];
              default_prio_q <= (default_prio_q & wr_keep[3:1]) | wr_set[3:1];
              lossless_q <= (lossless_q & wr_keep[15:8]) | wr_set[15:8];
            end
            P_MAX_FRAME: max_frame_q <= max_frame_clamp;
            P_MAC_LO: begin
              mac_addr_q[31:0] <= mac_lo_next;
              mac_set_q <= (mac_lo_next != 32'd0) || (mac_addr_q[47:32] != 16'd0);
            end
            P_MAC_HI: begin
              mac_addr_q[47:32] <= mac_hi_next;
              mac_set_q <= (mac_hi_next != 16'd0) || (mac_addr_q[31:0] != 32'd0);
            end
            P_PCP_MAP: pcp_map_q <= (pcp_map_q & wr_keep[PCP_MAP_W-1:0]) | wr_set[PCP_MAP_W-1:0];
            P_PAUSE_QUANTA: pause_quanta_q <= (pause_quanta_q & wr_keep[16-1:0]) | wr_set[16-1:0];
            P_REFRESH: refresh_q <= (refresh_q & wr_keep[REFRESH_W-1:0]) | wr_set[REFRESH_W-1:0];
            P_HEADROOM:
            headroom_sh_q <= (headroom_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            P_PFC_RX_EN:
            pfc_rx_en_q <= (pfc_rx_en_q & wr_keep[KP_PRIOS-1:0]) | wr_set[KP_PRIOS-1:0];
            P_PFC_RX_RATE: pfc_rx_rate_q <= pfc_rx_rate_min;
            P_PFC_RX_LIMIT:
            pfc_rx_limit_q <= (pfc_rx_limit_q & wr_keep[KP_PFC_RX_LIMIT_W-1:0]) |
                wr_set[KP_PFC_RX_LIMIT_W-1:0];
            P_TELEM: telem_en_q <= (telem_en_q & wr_keep[0]) | wr_set[0];
            P_CARVE: carve_sh_q <= (carve_sh_q & wr_keep[KP_CARVE_W-1:0]) | wr_set[KP_CARVE_W-1:0];
            default: begin
              for (d = 0; d < DSCP_REGS; d = d + 1) begin
                if (wr_word == P_DSCP_MAP + d[4:0]) begin
                  dscp_map_q[d*PCP_MAP_W+:PCP_MAP_W] <= (dscp_map_q[d*PCP_MAP_W+:PCP_MAP_W] & wr_keep[PCP_MAP_W-1:0]) | wr_set[PCP_MAP_W-1:0];
                end
              end
            end
          endcase
        end
      end

      always @(posedge active_clk or negedge rst_n) begin
        if (!rst_n) begin
          headroom_q <= {KP_CNT_W{1'b0}};
          carve_q <= {KP_CARVE_W{1'b0}};
        end else begin
          headroom_q <= headroom_sh_q;
          carve_q <= carve_sh_q;
        end
      end

      // stuck pause status
      wire stuck_clear_write = port_write && (wr_word == P_PFC_RX_STUCK);
      wire [KP_PRIOS-1:0] stuck_set = pr_stuck[p*KP_PRIOS+:KP_PRIOS];
      wire [KP_PRIOS-1:0] stuck_clear = stuck_clear_write ?
          (wr_data[KP_PRIOS-1:0] & wr_mask[KP_PRIOS-1:0]) : {KP_PRIOS{1'b0}};
      wire stuck_clk;
      reg [KP_PRIOS-1:0] stuck_q;

      kp_clock_gate u_stuck_gate (
          .clk(clk),
          .gate_en((|stuck_set) || stuck_clear_write),
          .test_en(scan_en),
          .gate_clk(stuck_clk)
      );

      // a stuck pause in the cycle of its clear stays set
      always @(posedge stuck_clk or negedge rst_n) begin
        if (!rst_n) begin
          stuck_q <= {KP_PRIOS{1'b0}};
        end else begin
          stuck_q <= (stuck_q & ~stuck_clear) | stuck_set;
        end
      end

      // readback
      reg [DATA_W-1:0] rdata;

      always @(*) begin
        rdata = {DATA_W{1'b0}};
        case (rd_word)
          P_CFG: rdata = cfg_value;
          P_MAX_FRAME: rdata[KP_LEN_W-1:0] = max_frame_q;
          P_MAC_LO: rdata = mac_addr_q[31:0];
          P_MAC_HI: rdata[15:0] = mac_addr_q[47:32];
          P_PCP_MAP: rdata[PCP_MAP_W-1:0] = pcp_map_q;
          P_PAUSE_QUANTA: rdata[15:0] = pause_quanta_q;
          P_REFRESH: rdata[REFRESH_W-1:0] = refresh_q;
          P_HEADROOM: rdata[KP_CNT_W-1:0] = headroom_sh_q;
          P_PFC_RX_EN: rdata[KP_PRIOS-1:0] = pfc_rx_en_q;
          P_PFC_RX_RATE: rdata[KP_PFC_RX_RATE_W-1:0] = pfc_rx_rate_q;
          P_PFC_RX_LIMIT: rdata[KP_PFC_RX_LIMIT_W-1:0] = pfc_rx_limit_q;
          P_PFC_RX_PAUSE: rdata[KP_PRIOS-1:0] = pr_pause[p*KP_PRIOS+:KP_PRIOS];
          P_PFC_RX_STUCK: rdata[KP_PRIOS-1:0] = stuck_status[p*KP_PRIOS+:KP_PRIOS];
          P_TELEM: rdata[0] = telem_en_q;
          P_CARVE: rdata[KP_CARVE_W-1:0] = carve_shadow[p*KP_CARVE_W+:KP_CARVE_W];
          P_CARVE_USED: rdata[KP_CARVE_W-1:0] = carve_port_used[p*KP_CNT_W+:KP_CARVE_W];
          default: rdata[PCP_MAP_W-1:0] = dscp_map_q[rd_word[2:0]*PCP_MAP_W+:PCP_MAP_W];
        endcase
      end

      assign port_rdata[p*DATA_W+:DATA_W] = rdata;
      assign stuck_status[p*KP_PRIOS+:KP_PRIOS] = stuck_q;

      // outputs
      assign cs_max_frame[p*KP_LEN_W+:KP_LEN_W] = max_frame_q;
      assign cs_trust_dscp[p] = trust_dscp_q;
      assign cs_default_prio[p*KP_PRIO_W+:KP_PRIO_W] = default_prio_q;
      assign cs_pcp_map[p*PCP_MAP_W+:PCP_MAP_W] = pcp_map_q;
      assign cs_dscp_map[p*64*KP_PRIO_W+:64*KP_PRIO_W] = dscp_map_q;
      assign cs_lossless_mask[p*KP_PRIOS+:KP_PRIOS] = lossless_q;
      assign cs_mac_addr[p*48+:48] = mac_addr_q;
      assign cs_mac_set[p] = mac_set_q;
      assign cs_pause_quanta[p*16+:16] = pause_quanta_q;
      assign cs_refresh[p*REFRESH_W+:REFRESH_W] = refresh_q;
      assign cs_headroom[p*KP_CNT_W+:KP_CNT_W] = headroom_q;
      assign cs_carve[p*KP_CNT_W+:KP_CNT_W] = {{(KP_CNT_W - KP_CARVE_W) {1'b0}}, carve_q};
      assign carve_shadow[p*KP_CARVE_W+:KP_CARVE_W] = carve_sh_q;
      assign cs_pfc_rx_en[p*KP_PRIOS+:KP_PRIOS] = pfc_rx_en_q;
      assign cs_pfc_rx_rate[p*KP_PFC_RX_RATE_W+:KP_PFC_RX_RATE_W] = pfc_rx_rate_q;
      assign cs_pfc_rx_limit[p*KP_PFC_RX_LIMIT_W+:KP_PFC_RX_LIMIT_W] = pfc_rx_limit_q;
      assign cs_telem_en[p] = telem_en_q;
    end
  endgenerate

  // per-queue thresholds, every one shadowed
  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_queue
      localparam [KP_QID_W-1:0] QID = q;
      wire queue_write = wr_valid && wr_queue && ({wr_port_idx, wr_prio} == QID);
      wire queue_clk;

      kp_clock_gate u_queue_gate (
          .clk(clk),
          .gate_en(queue_write),
          .test_en(scan_en),
          .gate_clk(queue_clk)
      );

      reg [  KP_CNT_W-1:0] floor_sh_q;
      reg [KP_ALPHA_W-1:0] alpha_sh_q;
      reg [  KP_CNT_W-1:0] xoff_sh_q;
      reg [  KP_CNT_W-1:0] xon_sh_q;
      reg [  KP_CNT_W-1:0] ecn_min_sh_q;
      reg [  KP_CNT_W-1:0] ecn_max_sh_q;
      reg [KP_SLOPE_W-1:0] ecn_slope_sh_q;

      always @(posedge queue_clk or negedge rst_n) begin
        if (!rst_n) begin
          floor_sh_q <= {KP_CNT_W{1'b0}};
          alpha_sh_q <= {KP_ALPHA_W{1'b0}};
          xoff_sh_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          xon_sh_q <= {KP_CNT_W{1'b0}};
          ecn_min_sh_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          ecn_max_sh_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          ecn_slope_sh_q <= {KP_SLOPE_W{1'b0}};
        end else begin
          case (wr_word[2:0])
            Q_FLOOR: floor_sh_q <= (floor_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            Q_ALPHA: alpha_sh_q <= (alpha_sh_q & wr_keep[KP_ALPHA_W-1:0]) | wr_set[KP_ALPHA_W-1:0];
            Q_XOFF: xoff_sh_q <= (xoff_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            Q_XON: xon_sh_q <= (xon_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            Q_ECN_MIN:
            ecn_min_sh_q <= (ecn_min_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            Q_ECN_MAX:
            ecn_max_sh_q <= (ecn_max_sh_q & wr_keep[KP_CNT_W-1:0]) | wr_set[KP_CNT_W-1:0];
            Q_ECN_SLOPE:
            ecn_slope_sh_q <= (ecn_slope_sh_q & wr_keep[KP_SLOPE_W-1:0]) | wr_set[KP_SLOPE_W-1:0];
            default: ;
          endcase
        end
      end

      reg [  KP_CNT_W-1:0] floor_q;
      reg [KP_ALPHA_W-1:0] alpha_q;
      reg [  KP_CNT_W-1:0] xoff_q;
      reg [  KP_CNT_W-1:0] xon_q;
      reg [  KP_CNT_W-1:0] ecn_min_q;
      reg [  KP_CNT_W-1:0] ecn_max_q;
      reg [KP_SLOPE_W-1:0] ecn_slope_q;

      always @(posedge active_clk or negedge rst_n) begin
        if (!rst_n) begin
          floor_q <= {KP_CNT_W{1'b0}};
          alpha_q <= {KP_ALPHA_W{1'b0}};
          xoff_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          xon_q <= {KP_CNT_W{1'b0}};
          ecn_min_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          ecn_max_q <= KP_RST_THRESH_MAX[KP_CNT_W-1:0];
          ecn_slope_q <= {KP_SLOPE_W{1'b0}};
        end else begin
          floor_q <= floor_sh_q;
          alpha_q <= alpha_sh_q;
          xoff_q <= xoff_sh_q;
          xon_q <= xon_sh_q;
          ecn_min_q <= ecn_min_sh_q;
          ecn_max_q <= ecn_max_sh_q;
          ecn_slope_q <= ecn_slope_sh_q;
        end
      end

      // readback returns the shadow
      reg [DATA_W-1:0] rdata;

      always @(*) begin
        rdata = {DATA_W{1'b0}};
        case (rd_word[2:0])
          Q_FLOOR: rdata[KP_CNT_W-1:0] = floor_sh_q;
          Q_ALPHA: rdata[KP_ALPHA_W-1:0] = alpha_sh_q;
          Q_XOFF: rdata[KP_CNT_W-1:0] = xoff_sh_q;
          Q_XON: rdata[KP_CNT_W-1:0] = xon_sh_q;
          Q_ECN_MIN: rdata[KP_CNT_W-1:0] = ecn_min_sh_q;
          Q_ECN_MAX: rdata[KP_CNT_W-1:0] = ecn_max_sh_q;
          Q_ECN_SLOPE: rdata[KP_SLOPE_W-1:0] = ecn_slope_sh_q;
          default: ;
        endcase
      end

      assign queue_rdata[q*DATA_W+:DATA_W] = rdata;

      assign cs_floor[q*KP_CNT_W+:KP_CNT_W] = floor_q;
      // the floor of the next cycle, which admission keeps with an operation
      // for the split of the one behind it
      assign cs_floor_next[q*KP_CNT_W+:KP_CNT_W] = commit_q ? floor_sh_q : floor_q;
      assign cs_alpha[q*KP_ALPHA_W+:KP_ALPHA_W] = alpha_q;
      assign cs_xoff[q*KP_CNT_W+:KP_CNT_W] = xoff_q;
      assign cs_xon[q*KP_CNT_W+:KP_CNT_W] = xon_q;
      assign cs_ecn_min[q*KP_CNT_W+:KP_CNT_W] = ecn_min_q;
      assign cs_ecn_max[q*KP_CNT_W+:KP_CNT_W] = ecn_max_q;
      assign cs_ecn_slope[q*KP_SLOPE_W+:KP_SLOPE_W] = ecn_slope_q;
    end
  endgenerate

  // readback
  reg [DATA_W-1:0] global_rdata;
  integer n;

  always @(*) begin
    global_rdata = {DATA_W{1'b0}};
    case (rd_word)
      W_ID: global_rdata = ID_VALUE;
      W_CTRL: global_rdata = ctrl_value;
      W_STATUS: begin
        global_rdata[0] = status_init_done;
        global_rdata[1] = status_stopped;
        global_rdata[15:8] = status_bank_awake;
        global_rdata[23:16] = status_bank_live;
      end
      W_INT_STATUS: global_rdata[KP_INT_COUNT-1:0] = int_status;
      W_INT_ENABLE: global_rdata[KP_INT_COUNT-1:0] = int_enable_q;
      W_TICK_DIV: global_rdata[TICK_W-1:0] = tick_div_q;
      W_SHARED_POOL: global_rdata[KP_CNT_W-1:0] = shared_pool_sh_q;
      W_CNP_INTERVAL: global_rdata[KP_CNP_TIME_W-1:0] = cnp_interval_q;
      W_WATCHDOG_TIME: global_rdata[KP_TIME_W-1:0] = wd_time_q;
      W_SLEEP_IDLE: global_rdata[KP_TIME_W-1:0] = sleep_idle_q;
      W_STRICT_MASK: global_rdata[KP_PRIOS-1:0] = strict_mask_q;
      W_QP_ECN_MIN: global_rdata[KP_CNT_W-1:0] = qp_ecn_min_sh_q;
      W_QP_ECN_MAX: global_rdata[KP_CNT_W-1:0] = qp_ecn_max_sh_q;
      W_QP_ECN_SLOPE: global_rdata[KP_SLOPE_W-1:0] = qp_ecn_slope_sh_q;
      W_QP_INDEX: global_rdata[KP_QP_IDX_W-1:0] = qp_index_q;
      W_QP_DATA_LO: global_rdata = qp_data_q[31:0];
      W_QP_DATA_HI: global_rdata = qp_data_q[63:32];
      W_QP_CMD: global_rdata[0] = qp_busy_q;
      W_TIME_US: global_rdata[KP_TIME_W-1:0] = now_us;
      W_BUF_USED: global_rdata[KP_CNT_W-1:0] = used_cells;
      W_CHARGED: global_rdata[KP_CNT_W-1:0] = charged_cells;
      W_SHARED_USED: global_rdata[KP_CNT_W-1:0] = shared_total;
      default: begin
        for (n = 0; n < KP_PRIOS; n = n + 1) begin
          if (rd_word == W_DRR_QUANTUM + n[4:0]) begin
            global_rdata[15:0] = drr_quantum_q[n*16+:16];
          end
        end
      end
    endcase
  end

  always @(*) begin
    cfg_rdata = {DATA_W{1'b0}};
    if (rd_global) begin
      cfg_rdata = global_rdata;
    end
    for (n = 0; n < NUM_PORTS; n = n + 1) begin
      if (rd_port && (rd_port_idx == n[KP_PORT_W-1:0])) begin
        cfg_rdata = port_rdata[n*DATA_W+:DATA_W];
      end
    end
    for (n = 0; n < NQ; n = n + 1) begin
      if (rd_queue && ({rd_port_idx, rd_prio} == n[KP_QID_W-1:0])) begin
        cfg_rdata = queue_rdata[n*DATA_W+:DATA_W];
      end
    end
  end

  // outputs
  assign int_enable = int_enable_q;
  assign int_clear = (global_write && (wr_word == W_INT_STATUS)) ?
      (wr_data[KP_INT_COUNT-1:0] & wr_mask[KP_INT_COUNT-1:0]) : {KP_INT_COUNT{1'b0}};
  assign tick_div = tick_div_q;
  assign cs_qp_req_valid = qp_req_valid_q;
  assign cs_qp_req_write = qp_req_write_q;
  assign cs_qp_req_idx = qp_req_idx_q;
  assign cs_qp_req_data = qp_data_q;
  assign qp_busy = qp_busy_q;
  assign cs_port_en = port_en_q[NUM_PORTS-1:0];
  assign cs_shared_pool = shared_pool_s2_q;
  assign cs_qp_ecn_min = qp_ecn_min_q;
  assign cs_qp_ecn_max = qp_ecn_max_q;
  assign cs_qp_ecn_slope = qp_ecn_slope_q;
  assign cs_cnp_interval = cnp_interval_q;
  assign cs_wd_time = wd_time_q;
  assign cs_sleep_idle = sleep_idle_q;
  assign cs_sleep_en = sleep_en_q;
  assign cs_strict_mask = strict_mask_q;
  assign cs_drr_quantum = drr_quantum_q;

endmodule
