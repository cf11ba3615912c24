module kp_csr_pm (
    clk,
    rst_n,
    scan_en,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    qreqn,
    qacceptn,
    qdeny,
    qactive,
    irq,
    mac_rx_tvalid,
    cr_tvalid,
    ig_ev,
    ic_ev,
    ad_ev,
    ad_carve_ev,
    ad_gev,
    ad_overrun_ev,
    ad_drop_valid,
    ad_drop_qid,
    ad_drop_reason,
    ad_int_lossless,
    pf_ev,
    pf_ev_storm,
    sc_ev_host_pkt,
    bf_ev_ecc_corr,
    bf_ev_ecc_uncorr,
    bf_wr_nofree,
    lk_int_parity,
    ig_pause_valid,
    ig_ctrl_ev,
    pr_ev_xoff,
    pr_stuck,
    pr_pause,
    ig_busy,
    pa_busy,
    ic_busy,
    ad_busy,
    bf_busy,
    lk_busy,
    sc_busy,
    pf_busy,
    pr_busy,
    lk_used_cells,
    ad_charged,
    ad_shared_total,
    ad_carve_port_used,
    bf_bank_awake,
    lk_bank_live,
    qc_init_done,
    cs_qp_req_valid,
    cs_qp_req_write,
    cs_qp_req_idx,
    cs_qp_req_data,
    qc_reg_ready,
    qc_reg_rsp_valid,
    qc_reg_rsp_data,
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
    cs_pfc_rx_en,
    cs_pfc_rx_rate,
    cs_pfc_rx_limit,
    cs_telem_en,
    cs_tick,
    cs_now_us,
    cs_rx_hold,
    cs_qstopped,
    cs_rx_clk_en
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  `include "kp_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam DATA_W = KP_AXIL_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam STAT_W = 64;
  localparam REFRESH_W = 20;
  localparam TICK_W = 16;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  // verilator lint_off UNUSEDSIGNAL
  input wire [2:0] s_axil_awprot;
  // verilator lint_on UNUSEDSIGNAL
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_araddr;
  // verilator lint_off UNUSEDSIGNAL
  input wire [2:0] s_axil_arprot;
  // verilator lint_on UNUSEDSIGNAL
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire qreqn;
  output wire qacceptn;
  output wire qdeny;
  output wire qactive;
  output wire irq;
  input wire [NUM_PORTS-1:0] mac_rx_tvalid;
  input wire cr_tvalid;
  input wire [NUM_PORTS*KP_IG_EV_W-1:0] ig_ev;
  input wire [NUM_PORTS*KP_IC_EV_W-1:0] ic_ev;
  input wire [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  input wire [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  input wire [KP_AD_GEV_W-1:0] ad_gev;
  input wire [NUM_PORTS-1:0] ad_overrun_ev;
  input wire ad_drop_valid;
  input wire [KP_QID_W-1:0] ad_drop_qid;
  input wire [1:0] ad_drop_reason;
  input wire ad_int_lossless;
  input wire [NUM_PORTS*KP_PF_EV_W-1:0] pf_ev;
  input wire pf_ev_storm;
  input wire sc_ev_host_pkt;
  input wire bf_ev_ecc_corr;
  input wire bf_ev_ecc_uncorr;
  input wire bf_wr_nofree;
  input wire lk_int_parity;
  input wire [NUM_PORTS-1:0] ig_pause_valid;
  input wire [NUM_PORTS-1:0] ig_ctrl_ev;
  input wire [NQ-1:0] pr_ev_xoff;
  input wire [NQ-1:0] pr_stuck;
  input wire [NQ-1:0] pr_pause;
  input wire [NUM_PORTS-1:0] ig_busy;
  input wire [NUM_PORTS-1:0] pa_busy;
  input wire [NUM_PORTS-1:0] ic_busy;
  input wire ad_busy;
  input wire bf_busy;
  input wire lk_busy;
  input wire sc_busy;
  input wire [NUM_PORTS-1:0] pf_busy;
  input wire [NUM_PORTS-1:0] pr_busy;
  input wire [KP_CNT_W-1:0] lk_used_cells;
  input wire [KP_CNT_W-1:0] ad_charged;
  input wire [KP_CNT_W-1:0] ad_shared_total;
  input wire [NUM_PORTS*KP_CNT_W-1:0] ad_carve_port_used;
  input wire [KP_BANKS-1:0] bf_bank_awake;
  input wire [KP_BANKS-1:0] lk_bank_live;
  input wire qc_init_done;
  output wire cs_qp_req_valid;
  output wire cs_qp_req_write;
  output wire [KP_QP_IDX_W-1:0] cs_qp_req_idx;
  output wire [KP_QP_ENTRY_W-1:0] cs_qp_req_data;
  input wire qc_reg_ready;
  input wire qc_reg_rsp_valid;
  input wire [KP_QP_ENTRY_W-1:0] qc_reg_rsp_data;
  output wire [NUM_PORTS-1:0] cs_port_en;
  output wire [NUM_PORTS*KP_LEN_W-1:0] cs_max_frame;
  output wire [NUM_PORTS-1:0] cs_trust_dscp;
  output wire [NUM_PORTS*KP_PRIO_W-1:0] cs_default_prio;
  output wire [NUM_PORTS*KP_PRIOS*KP_PRIO_W-1:0] cs_pcp_map;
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
  output wire [NQ-1:0] cs_pfc_rx_en;
  output wire [NUM_PORTS*KP_PFC_RX_RATE_W-1:0] cs_pfc_rx_rate;
  output wire [NUM_PORTS*KP_PFC_RX_LIMIT_W-1:0] cs_pfc_rx_limit;
  output wire [NUM_PORTS-1:0] cs_telem_en;
  output wire cs_tick;
  output wire [KP_TIME_W-1:0] cs_now_us;
  output wire cs_rx_hold;
  output wire cs_qstopped;
  output wire [NUM_PORTS-1:0] cs_rx_clk_en;

  // register port
  wire wr_valid;
  wire [KP_AXIL_ADDR_W-1:0] wr_addr;
  wire [DATA_W-1:0] wr_data;
  wire [STRB_W-1:0] wr_strb;
  wire rd_start;
  wire [KP_AXIL_ADDR_W-1:0] rd_addr;
  reg rd_done_q;
  reg [DATA_W-1:0] rd_data_q;
  reg rd_err_q;
  wire axil_open;
  wire wr_err;

  kp_csr_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .stopped(cs_qstopped),
      .wr_valid(wr_valid),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .wr_err(wr_err),
      .rd_start(rd_start),
      .rd_addr(rd_addr),
      .rd_done(rd_done_q),
      .rd_data(rd_data_q),
      .rd_err(rd_err_q),
      .axil_open(axil_open)
  );

  // address decode
  wire wr_global;
  wire wr_port;
  wire wr_queue;
  wire wr_hit;
  wire [4:0] wr_word;
  wire [KP_PORT_W-1:0] wr_port_idx;
  wire [KP_PRIO_W-1:0] wr_prio;
  wire rd_global;
  wire rd_port;
  wire rd_queue;
  wire rd_pstat;
  wire rd_gstat;
  wire rd_drop;
  wire rd_hit;
  wire [4:0] rd_word;
  wire [KP_PORT_W-1:0] rd_port_idx;
  wire [KP_PRIO_W-1:0] rd_prio;
  wire [4:0] rd_counter;
  wire [KP_QID_W-1:0] rd_qid;
  wire [1:0] rd_reason;
  wire rd_high;

  // the write side needs only the register fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire wr_pstat;
  wire wr_gstat;
  wire wr_drop;
  wire [4:0] wr_counter;
  wire [KP_QID_W-1:0] wr_qid;
  wire [1:0] wr_reason;
  wire wr_high;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_err = !wr_hit;

  kp_csr_decode #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wr_decode (
      .addr(wr_addr),
      .dec_global(wr_global),
      .dec_port(wr_port),
      .dec_queue(wr_queue),
      .dec_pstat(wr_pstat),
      .dec_gstat(wr_gstat),
      .dec_drop(wr_drop),
      .dec_hit(wr_hit),
      .dec_word(wr_word),
      .dec_port_idx(wr_port_idx),
      .dec_prio(wr_prio),
      .dec_counter(wr_counter),
      .dec_qid(wr_qid),
      .dec_reason(wr_reason),
      .dec_high(wr_high)
  );

  kp_csr_decode #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rd_decode (
      .addr(rd_addr),
      .dec_global(rd_global),
      .dec_port(rd_port),
      .dec_queue(rd_queue),
      .dec_pstat(rd_pstat),
      .dec_gstat(rd_gstat),
      .dec_drop(rd_drop),
      .dec_hit(rd_hit),
      .dec_word(rd_word),
      .dec_port_idx(rd_port_idx),
      .dec_prio(rd_prio),
      .dec_counter(rd_counter),
      .dec_qid(rd_qid),
      .dec_reason(rd_reason),
      .dec_high(rd_high)
  );

  // configuration registers
  wire [DATA_W-1:0] cfg_rdata;
  wire [KP_INT_COUNT-1:0] int_status;
  wire [KP_INT_COUNT-1:0] int_enable;
  wire [KP_INT_COUNT-1:0] int_clear;
  wire [TICK_W-1:0] tick_div;
  wire qp_busy;

  kp_csr_regs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_regs (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_global(wr_global),
      .wr_port(wr_port),
      .wr_queue(wr_queue),
      .wr_word(wr_word),
      .wr_port_idx(wr_port_idx),
      .wr_prio(wr_prio),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .rd_global(rd_global),
      .rd_port(rd_port),
      .rd_queue(rd_queue),
      .rd_word(rd_word),
      .rd_port_idx(rd_port_idx),
      .rd_prio(rd_prio),
      .cfg_rdata(cfg_rdata),
      .int_status(int_status),
      .int_enable(int_enable),
      .int_clear(int_clear),
      .tick_div(tick_div),
      .status_init_done(qc_init_done),
      .status_stopped(cs_qstopped),
      .status_bank_awake(bf_bank_awake),
      .status_bank_live(lk_bank_live),
      .now_us(cs_now_us),
      .used_cells(lk_used_cells),
      .charged_cells(ad_charged),
      .shared_total(ad_shared_total),
      .carve_port_used(ad_carve_port_used),
      .qc_reg_ready(qc_reg_ready),
      .qc_reg_rsp_valid(qc_reg_rsp_valid),
      .qc_reg_rsp_data(qc_reg_rsp_data),
      .cs_qp_req_valid(cs_qp_req_valid),
      .cs_qp_req_write(cs_qp_req_write),
      .cs_qp_req_idx(cs_qp_req_idx),
      .cs_qp_req_data(cs_qp_req_data),
      .qp_busy(qp_busy),
      .cs_port_en(cs_port_en),
      .cs_max_frame(cs_max_frame),
      .cs_trust_dscp(cs_trust_dscp),
      .cs_default_prio(cs_default_prio),
      .cs_pcp_map(cs_pcp_map),
      .cs_dscp_map(cs_dscp_map),
      .cs_lossless_mask(cs_lossless_mask),
      .cs_mac_addr(cs_mac_addr),
      .cs_mac_set(cs_mac_set),
      .cs_pause_quanta(cs_pause_quanta),
      .cs_refresh(cs_refresh),
      .cs_headroom(cs_headroom),
      .cs_carve(cs_carve),
      .cs_floor(cs_floor),
      .cs_floor_next(cs_floor_next),
      .cs_alpha(cs_alpha),
      .cs_xoff(cs_xoff),
      .cs_xon(cs_xon),
      .cs_ecn_min(cs_ecn_min),
      .cs_ecn_max(cs_ecn_max),
      .cs_ecn_slope(cs_ecn_slope),
      .cs_shared_pool(cs_shared_pool),
      .cs_qp_ecn_min(cs_qp_ecn_min),
      .cs_qp_ecn_max(cs_qp_ecn_max),
      .cs_qp_ecn_slope(cs_qp_ecn_slope),
      .cs_cnp_interval(cs_cnp_interval),
      .cs_wd_time(cs_wd_time),
      .cs_sleep_idle(cs_sleep_idle),
      .cs_sleep_en(cs_sleep_en),
      .cs_strict_mask(cs_strict_mask),
      .cs_drr_quantum(cs_drr_quantum),
      .pr_pause(pr_pause),
      .pr_stuck(pr_stuck),
      .cs_pfc_rx_en(cs_pfc_rx_en),
      .cs_pfc_rx_rate(cs_pfc_rx_rate),
      .cs_pfc_rx_limit(cs_pfc_rx_limit),
      .cs_telem_en(cs_telem_en)
  );

  // statistics
  wire [STAT_W-1:0] stat_value;

  kp_csr_stats #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stats (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ig_ev(ig_ev),
      .ic_ev(ic_ev),
      .ad_ev(ad_ev),
      .ad_carve_ev(ad_carve_ev),
      .pf_ev(pf_ev),
      .ad_gev(ad_gev),
      .ad_overrun_ev(ad_overrun_ev),
      .ig_pause_valid(ig_pause_valid),
      .ig_ctrl_ev(ig_ctrl_ev),
      .pr_ev_xoff(pr_ev_xoff),
      .sc_ev_host_pkt(sc_ev_host_pkt),
      .bf_ev_ecc_corr(bf_ev_ecc_corr),
      .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
      .bf_wr_nofree(bf_wr_nofree),
      .pf_ev_storm(pf_ev_storm),
      .rd_pstat(rd_pstat),
      .rd_port_idx(rd_port_idx),
      .rd_counter(rd_counter),
      .stat_value(stat_value)
  );

  // drop counters
  reg drop_req_q;
  wire drop_grant;
  wire drop_data_valid;
  wire [STAT_W-1:0] drop_data;
  wire drop_busy;

  kp_csr_drop #(
      .NUM_PORTS(NUM_PORTS)
  ) u_drop (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ad_drop_valid(ad_drop_valid),
      .ad_drop_qid(ad_drop_qid),
      .ad_drop_reason(ad_drop_reason),
      .rd_req(drop_req_q),
      .rd_qid(rd_qid),
      .rd_reason(rd_reason),
      .rd_grant(drop_grant),
      .rd_data_valid(drop_data_valid),
      .rd_data(drop_data),
      .drop_busy(drop_busy)
  );

  // read engine, a low-word counter read also loads the high-word holding register
  wire rd_counter_region = rd_pstat || rd_gstat || rd_drop;
  wire rd_ram = rd_drop && !rd_high;
  reg [DATA_W-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_req_q <= 1'b0;
      rd_done_q <= 1'b0;
      rd_err_q <= 1'b0;
      rd_data_q <= {DATA_W{1'b0}};
      hold_q <= {DATA_W{1'b0}};
    end else begin
      rd_done_q <= 1'b0;
      if (rd_start) begin
        if (!rd_hit) begin
          rd_done_q <= 1'b1;
          rd_err_q  <= 1'b1;
          rd_data_q <= {DATA_W{1'b0}};
        end else if (rd_ram) begin
          drop_req_q <= 1'b1;
        end else begin
          rd_done_q <= 1'b1;
          rd_err_q  <= 1'b0;
          if (!rd_counter_region) begin
            rd_data_q <= cfg_rdata;
          end else if (rd_high) begin
            rd_data_q <= hold_q;
          end else begin
            rd_data_q <= stat_value[DATA_W-1:0];
            hold_q <= stat_value[STAT_W-1:DATA_W];
          end
        end
      end
      if (drop_grant) begin
        drop_req_q <= 1'b0;
      end
      if (drop_data_valid) begin
        rd_done_q <= 1'b1;
        rd_err_q <= 1'b0;
        rd_data_q <= drop_data[DATA_W-1:0];
        hold_q <= drop_data[STAT_W-1:DATA_W];
      end
    end
  end

  // interrupts
  wire [KP_INT_COUNT-1:0] int_cause;

  assign int_cause[KP_INT_LOSSLESS_DROP] = ad_int_lossless;
  assign int_cause[KP_INT_CR_UNDERFLOW] = ad_gev[KP_GS_CR_UNDERFLOW-KP_GS_CR_UNKNOWN_QP];
  assign int_cause[KP_INT_ECC_UNCORRECTABLE] = bf_ev_ecc_uncorr;
  assign int_cause[KP_INT_NO_FREE_CELL] = bf_wr_nofree;
  assign int_cause[KP_INT_STORM] = pf_ev_storm;
  assign int_cause[KP_INT_PARITY_FATAL] = lk_int_parity;
  assign int_cause[KP_INT_PFC_RX_STUCK] = |pr_stuck;

  kp_csr_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .int_cause(int_cause),
      .int_clear(int_clear),
      .int_enable(int_enable),
      .int_status(int_status),
      .irq(irq)
  );

  // clocking and q-channel
  wire csr_busy = axil_open || qp_busy || drop_busy;

  kp_csr_power #(
      .NUM_PORTS(NUM_PORTS)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .mac_rx_tvalid(mac_rx_tvalid),
      .cr_tvalid(cr_tvalid),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .ig_busy(ig_busy),
      .pa_busy(pa_busy),
      .ic_busy(ic_busy),
      .ad_busy(ad_busy),
      .bf_busy(bf_busy),
      .lk_busy(lk_busy),
      .sc_busy(sc_busy),
      .pf_busy(pf_busy),
      .pr_busy(pr_busy),
      .csr_busy(csr_busy),
      .lk_used_cells(lk_used_cells),
      .qc_init_done(qc_init_done),
      .tick_div(tick_div),
      .cs_tick(cs_tick),
      .cs_now_us(cs_now_us),
      .cs_rx_hold(cs_rx_hold),
      .cs_qstopped(cs_qstopped),
      .cs_rx_clk_en(cs_rx_clk_en)
  );

endmodule
