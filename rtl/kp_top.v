module kp_top (
  clk,
  rst_n,
  scan_en,
  mac_rx_tdata,
  mac_rx_tkeep,
  mac_rx_tvalid,
  mac_rx_tready,
  mac_rx_tlast,
  mac_rx_tuser,
  pfc_req,
  pfc_gnt,
  pfc_tdata,
  pfc_tkeep,
  pfc_tvalid,
  pfc_tready,
  pfc_tlast,
  tx_pause,
  host_tdata,
  host_tkeep,
  host_tvalid,
  host_tready,
  host_tlast,
  host_tuser,
  cr_tdata,
  cr_tvalid,
  cr_tready,
  cnp_tdata,
  cnp_tvalid,
  cnp_tready,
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
  irq
);

  parameter NUM_PORTS = 1;
  parameter MAC_W = 512;

`include "kp_params.vh"
`include "kp_records.vh"
`include "kp_stats.vh"

  localparam KEEP_W = MAC_W / 8;
  localparam NQ = NUM_PORTS * KP_PRIOS;

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  // mac receive
  input wire [NUM_PORTS*MAC_W-1:0] mac_rx_tdata;
  input wire [NUM_PORTS*KEEP_W-1:0] mac_rx_tkeep;
  input wire [NUM_PORTS-1:0] mac_rx_tvalid;
  output wire [NUM_PORTS-1:0] mac_rx_tready;
  input wire [NUM_PORTS-1:0] mac_rx_tlast;
  input wire [NUM_PORTS-1:0] mac_rx_tuser;

  // pfc transmit
  output wire [NUM_PORTS-1:0] pfc_req;
  input wire [NUM_PORTS-1:0] pfc_gnt;
  output wire [NUM_PORTS*MAC_W-1:0] pfc_tdata;
  output wire [NUM_PORTS*KEEP_W-1:0] pfc_tkeep;
  output wire [NUM_PORTS-1:0] pfc_tvalid;
  input wire [NUM_PORTS-1:0] pfc_tready;
  output wire [NUM_PORTS-1:0] pfc_tlast;

  // transmit pause
  output wire [NUM_PORTS*KP_PRIOS-1:0] tx_pause;

  // host packets
  output wire [KP_HOST_W-1:0] host_tdata;
  output wire [KP_HOST_KEEP_W-1:0] host_tkeep;
  output wire host_tvalid;
  input wire host_tready;
  output wire host_tlast;
  output wire [KP_HOST_USER_W-1:0] host_tuser;

  // credit return
  input wire [KP_CR_W-1:0] cr_tdata;
  input wire cr_tvalid;
  output wire cr_tready;

  // cnp request
  output wire [KP_CNP_W-1:0] cnp_tdata;
  output wire cnp_tvalid;
  input wire cnp_tready;

  // registers
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [KP_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [KP_AXIL_DATA_W/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KP_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [KP_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // power and interrupt
  input wire qreqn;
  output wire qacceptn;
  output wire qdeny;
  output wire qactive;
  output wire irq;

  // reset
  wire rst_sync_n;

  // cell bus
  wire ig_cell_valid;
  wire [KP_CELL_W-1:0] ig_cell_data;
  wire [KP_PORT_W-1:0] ig_cell_port;
  wire ig_cell_first;
  wire ig_cell_last;
  wire [KP_CELL_BYTES_W-1:0] ig_cell_bytes;
  wire [2:0] ig_cell_err;
  wire [NUM_PORTS-1:0] ig_busy;
  wire [NUM_PORTS*KP_IG_EV_W-1:0] ig_ev;

  // pause reception
  wire [NUM_PORTS-1:0] ig_pause_valid;
  wire [NUM_PORTS*KP_PE_W-1:0] ig_pause_event;
  wire [NUM_PORTS-1:0] ig_ctrl_ev;
  wire [NQ-1:0] pr_ev_xoff;
  wire [NQ-1:0] pr_stuck;
  wire [NUM_PORTS-1:0] pr_busy;

  // header events and verdicts
  wire pa_he_valid;
  wire [KP_HE_W-1:0] pa_he_data;
  wire [NUM_PORTS-1:0] pa_busy;
  wire ic_vd_valid;
  wire [KP_VD_W-1:0] ic_vd_data;
  wire [NUM_PORTS-1:0] ic_busy;
  wire [NUM_PORTS*KP_IC_EV_W-1:0] ic_ev;

  // admission
  wire ad_dec_valid;
  wire [KP_DEC_W-1:0] ad_dec_data;
  wire [NQ*KP_CNT_W-1:0] ad_pp_occ;
  wire [NQ*KP_CNT_W-1:0] ad_pp_occ_all;
  wire [KP_CNT_W-1:0] ad_shared_total;
  wire [NUM_PORTS*KP_CNT_W-1:0] ad_carve_port_used;
  wire [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  wire [NQ-1:0] ad_pp_hdrm_nz;
  wire [NQ-1:0] ad_pp_pending;
  wire ad_enq_valid;
  wire [KP_QID_W-1:0] ad_enq_qid;
  wire ad_enq_hdrm;
  wire [KP_CNT_W-1:0] ad_charged;
  wire [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  wire [KP_AD_GEV_W-1:0] ad_gev;
  wire [NUM_PORTS-1:0] ad_overrun_ev;
  wire ad_drop_valid;
  wire [KP_QID_W-1:0] ad_drop_qid;
  wire [1:0] ad_drop_reason;
  wire ad_int_lossless;
  wire ad_busy;
  wire qc_init_done;
  wire qc_unch_ready;
  wire qc_cr_ready;
  wire qc_reg_ready;
  wire qc_reg_rsp_valid;
  wire [KP_QP_ENTRY_W-1:0] qc_reg_rsp_data;

  // buffer write and read
  wire bf_wr_valid;
  wire bf_wr_write;
  wire [KP_CELL_IDX_W-1:0] bf_wr_cell;
  wire [KP_PORT_W-1:0] bf_wr_port;
  wire bf_wr_first;
  wire bf_wr_last;
  wire [KP_CELL_BYTES_W-1:0] bf_wr_bytes;
  wire [2:0] bf_wr_err;
  wire bf_wr_nofree;
  wire bf_rd_ready;
  wire bf_rd_fire;
  wire [KP_CELL_IDX_W-1:0] bf_rd_cell;
  wire [KP_RL_W-1:0] bf_rd_rl;
  wire bf_out_valid;
  wire [KP_CELL_W-1:0] bf_out_data;
  wire [KP_RS_W-1:0] bf_out_side;
  wire bf_out_ecc_err;
  wire [KP_BANKS-1:0] bf_bank_sleep;
  wire [KP_BANKS-1:0] bf_bank_awake;
  wire bf_ev_ecc_corr;
  wire bf_ev_ecc_uncorr;
  wire bf_busy;

  // link
  wire [NUM_PORTS-1:0] lk_port_rej;
  wire [KP_BANKS-1:0] lk_fl_avail;
  wire [KP_BANKS*KP_ROW_W-1:0] lk_fl_head;
  wire [KP_BANKS-1:0] lk_bank_free_nz;
  wire [KP_BANKS-1:0] lk_bank_live;
  wire lk_rd_valid;
  wire [KP_CELL_IDX_W-1:0] lk_rd_cell;
  wire [KP_RS_W-1:0] lk_rd_side;
  wire [KP_RL_W-1:0] lk_rd_rl;
  wire [NQ-1:0] lk_q_nonempty;
  wire lk_deq_ready;
  wire lk_deq_done;
  wire [KP_QID_W-1:0] lk_deq_qid;
  wire [KP_LEN_W-1:0] lk_deq_len;
  wire lk_rel0_valid;
  wire [KP_QID_W-1:0] lk_rel0_qid;
  wire lk_rel0_carve;
  wire lk_rel1_valid;
  wire [KP_QID_W-1:0] lk_rel1_qid;
  wire [KP_PKT_CELLS_W-1:0] lk_rel1_cells;
  wire lk_rel1_carve;
  wire lk_unch_valid;
  wire [KP_UN_W-1:0] lk_unch_data;
  wire [KP_CNT_W-1:0] lk_held_cells;
  wire [KP_CNT_W-1:0] lk_used_cells;
  wire lk_int_parity;
  wire lk_busy;

  // scheduler
  wire sc_deq_valid;
  wire [KP_QID_W-1:0] sc_deq_qid;
  wire [NQ-1:0] sc_deq_pick;
  wire sc_rd_room;
  wire sc_cr_valid;
  wire [KP_CR_W-1:0] sc_cr_data;
  wire sc_ev_host_pkt;
  wire sc_busy;

  // pfc
  wire [NQ-1:0] pf_xoff;
  wire [NQ-1:0] pf_drop_mode;
  wire [NUM_PORTS*KP_PF_EV_W-1:0] pf_ev;
  wire pf_ev_storm;
  wire [NUM_PORTS-1:0] pf_busy;

  // configuration and power
  wire [NUM_PORTS-1:0] cs_port_en;
  wire [NUM_PORTS*KP_LEN_W-1:0] cs_max_frame;
  wire [NUM_PORTS-1:0] cs_trust_dscp;
  wire [NUM_PORTS*KP_PRIO_W-1:0] cs_default_prio;
  wire [NUM_PORTS*KP_PRIOS*KP_PRIO_W-1:0] cs_pcp_map;
  wire [NUM_PORTS*64*KP_PRIO_W-1:0] cs_dscp_map;
  wire [NUM_PORTS*KP_PRIOS-1:0] cs_lossless_mask;
  wire [NUM_PORTS*48-1:0] cs_mac_addr;
  wire [NUM_PORTS-1:0] cs_mac_set;
  wire [NUM_PORTS*16-1:0] cs_pause_quanta;
  wire [NUM_PORTS*20-1:0] cs_refresh;
  wire [NUM_PORTS*KP_CNT_W-1:0] cs_headroom;
  wire [NUM_PORTS*KP_CNT_W-1:0] cs_carve;
  wire [NQ*KP_CNT_W-1:0] cs_floor;
  wire [NQ*KP_CNT_W-1:0] cs_floor_next;
  wire [NQ*KP_ALPHA_W-1:0] cs_alpha;
  wire [NQ*KP_CNT_W-1:0] cs_xoff;
  wire [NQ*KP_CNT_W-1:0] cs_xon;
  wire [NQ*KP_CNT_W-1:0] cs_ecn_min;
  wire [NQ*KP_CNT_W-1:0] cs_ecn_max;
  wire [NQ*KP_SLOPE_W-1:0] cs_ecn_slope;
  wire [KP_CNT_W-1:0] cs_shared_pool;
  wire [KP_CNT_W-1:0] cs_qp_ecn_min;
  wire [KP_CNT_W-1:0] cs_qp_ecn_max;
  wire [KP_SLOPE_W-1:0] cs_qp_ecn_slope;
  wire [KP_CNP_TIME_W-1:0] cs_cnp_interval;
  wire [KP_TIME_W-1:0] cs_wd_time;
  wire [KP_TIME_W-1:0] cs_sleep_idle;
  wire cs_sleep_en;
  wire [KP_PRIOS-1:0] cs_strict_mask;
  wire [KP_PRIOS*16-1:0] cs_drr_quantum;
  wire [NQ-1:0] cs_pfc_rx_en;
  wire [NUM_PORTS*KP_PFC_RX_RATE_W-1:0] cs_pfc_rx_rate;
  wire [NUM_PORTS*KP_PFC_RX_LIMIT_W-1:0] cs_pfc_rx_limit;
  wire [NUM_PORTS-1:0] cs_telem_en;
  wire cs_tick;
  wire [KP_TIME_W-1:0] cs_now_us;
  wire cs_rx_hold;
  wire cs_qstopped;
  wire [NUM_PORTS-1:0] cs_rx_clk_en;
  wire cs_qp_req_valid;
  wire cs_qp_req_write;
  wire [KP_QP_IDX_W-1:0] cs_qp_req_idx;
  wire [KP_QP_ENTRY_W-1:0] cs_qp_req_data;

  kp_reset_sync u_reset_sync (
    .clk(clk),
    .rst_n_in(rst_n),
    .rst_n_out(rst_sync_n)
  );

  kp_ingress #(
    .NUM_PORTS(NUM_PORTS),
    .MAC_W(MAC_W)
  ) u_ingress (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .mac_rx_tdata(mac_rx_tdata),
    .mac_rx_tkeep(mac_rx_tkeep),
    .mac_rx_tvalid(mac_rx_tvalid),
    .mac_rx_tready(mac_rx_tready),
    .mac_rx_tlast(mac_rx_tlast),
    .mac_rx_tuser(mac_rx_tuser),
    .cs_port_en(cs_port_en),
    .cs_max_frame(cs_max_frame),
    .cs_mac_addr(cs_mac_addr),
    .cs_mac_set(cs_mac_set),
    .cs_rx_hold(cs_rx_hold),
    .cs_rx_clk_en(cs_rx_clk_en),
    .ig_cell_valid(ig_cell_valid),
    .ig_cell_data(ig_cell_data),
    .ig_cell_port(ig_cell_port),
    .ig_cell_first(ig_cell_first),
    .ig_cell_last(ig_cell_last),
    .ig_cell_bytes(ig_cell_bytes),
    .ig_cell_err(ig_cell_err),
    .ig_busy(ig_busy),
    .ig_ev(ig_ev),
    .ig_ctrl_ev(ig_ctrl_ev),
    .ig_pause_valid(ig_pause_valid),
    .ig_pause_event(ig_pause_event)
  );

  kp_parser #(
    .NUM_PORTS(NUM_PORTS)
  ) u_parser (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .ig_cell_valid(ig_cell_valid),
    .ig_cell_data(ig_cell_data),
    .ig_cell_port(ig_cell_port),
    .ig_cell_first(ig_cell_first),
    .ig_cell_last(ig_cell_last),
    .ig_cell_bytes(ig_cell_bytes),
    .cs_trust_dscp(cs_trust_dscp),
    .cs_default_prio(cs_default_prio),
    .cs_pcp_map(cs_pcp_map),
    .cs_dscp_map(cs_dscp_map),
    .cs_max_frame(cs_max_frame),
    .cs_rx_clk_en(cs_rx_clk_en),
    .pa_he_valid(pa_he_valid),
    .pa_he_data(pa_he_data),
    .pa_busy(pa_busy)
  );

  kp_icrc #(
    .NUM_PORTS(NUM_PORTS)
  ) u_icrc (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .ig_cell_valid(ig_cell_valid),
    .ig_cell_data(ig_cell_data),
    .ig_cell_port(ig_cell_port),
    .ig_cell_first(ig_cell_first),
    .ig_cell_last(ig_cell_last),
    .ig_cell_bytes(ig_cell_bytes),
    .ig_cell_err(ig_cell_err),
    .cs_rx_clk_en(cs_rx_clk_en),
    .ic_vd_valid(ic_vd_valid),
    .ic_vd_data(ic_vd_data),
    .ic_busy(ic_busy),
    .ic_ev(ic_ev)
  );

  // admission pipeline
  kp_admission #(
    .NUM_PORTS(NUM_PORTS)
  ) u_admission (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .pa_he_valid(pa_he_valid),
    .pa_he_data(pa_he_data),
    .lk_unch_valid(lk_unch_valid),
    .lk_unch_data(lk_unch_data),
    .qc_unch_ready(qc_unch_ready),
    .sc_cr_valid(sc_cr_valid),
    .sc_cr_data(sc_cr_data),
    .qc_cr_ready(qc_cr_ready),
    .cs_qp_req_valid(cs_qp_req_valid),
    .cs_qp_req_write(cs_qp_req_write),
    .cs_qp_req_idx(cs_qp_req_idx),
    .cs_qp_req_data(cs_qp_req_data),
    .qc_reg_ready(qc_reg_ready),
    .qc_reg_rsp_valid(qc_reg_rsp_valid),
    .qc_reg_rsp_data(qc_reg_rsp_data),
    .qc_init_done(qc_init_done),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rel0_qid(lk_rel0_qid),
    .lk_rel0_carve(lk_rel0_carve),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_qid(lk_rel1_qid),
    .lk_rel1_cells(lk_rel1_cells),
    .lk_rel1_carve(lk_rel1_carve),
    .lk_held_cells(lk_held_cells),
    .pf_xoff(pf_xoff),
    .pf_drop_mode(pf_drop_mode),
    .cs_lossless_mask(cs_lossless_mask),
    .cs_headroom(cs_headroom),
    .cs_carve(cs_carve),
    .cs_floor(cs_floor),
    .cs_floor_next(cs_floor_next),
    .cs_alpha(cs_alpha),
    .cs_ecn_min(cs_ecn_min),
    .cs_ecn_max(cs_ecn_max),
    .cs_ecn_slope(cs_ecn_slope),
    .cs_shared_pool(cs_shared_pool),
    .cs_qp_ecn_min(cs_qp_ecn_min),
    .cs_qp_ecn_max(cs_qp_ecn_max),
    .cs_qp_ecn_slope(cs_qp_ecn_slope),
    .cs_cnp_interval(cs_cnp_interval),
    .cs_now_us(cs_now_us),
    .ad_dec_valid(ad_dec_valid),
    .ad_dec_data(ad_dec_data),
    .ad_pp_occ(ad_pp_occ),
    .ad_pp_occ_all(ad_pp_occ_all),
    .ad_pp_hdrm_nz(ad_pp_hdrm_nz),
    .ad_pp_pending(ad_pp_pending),
    .ad_enq_valid(ad_enq_valid),
    .ad_enq_qid(ad_enq_qid),
    .ad_enq_hdrm(ad_enq_hdrm),
    .ad_charged(ad_charged),
    .ad_shared_total(ad_shared_total),
    .ad_carve_port_used(ad_carve_port_used),
    .ad_carve_ev(ad_carve_ev),
    .cnp_tdata(cnp_tdata),
    .cnp_tvalid(cnp_tvalid),
    .cnp_tready(cnp_tready),
    .ad_ev(ad_ev),
    .ad_gev(ad_gev),
    .ad_overrun_ev(ad_overrun_ev),
    .ad_drop_valid(ad_drop_valid),
    .ad_drop_qid(ad_drop_qid),
    .ad_drop_reason(ad_drop_reason),
    .ad_int_lossless(ad_int_lossless),
    .ad_busy(ad_busy)
  );

  kp_buf #(
    .NUM_PORTS(NUM_PORTS)
  ) u_buf (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .ig_cell_valid(ig_cell_valid),
    .ig_cell_data(ig_cell_data),
    .ig_cell_port(ig_cell_port),
    .ig_cell_first(ig_cell_first),
    .ig_cell_last(ig_cell_last),
    .ig_cell_bytes(ig_cell_bytes),
    .ig_cell_err(ig_cell_err),
    .ig_busy(ig_busy),
    .lk_port_rej(lk_port_rej),
    .lk_fl_avail(lk_fl_avail),
    .lk_fl_head(lk_fl_head),
    .lk_bank_free_nz(lk_bank_free_nz),
    .lk_bank_live(lk_bank_live),
    .bf_wr_valid(bf_wr_valid),
    .bf_wr_write(bf_wr_write),
    .bf_wr_cell(bf_wr_cell),
    .bf_wr_port(bf_wr_port),
    .bf_wr_first(bf_wr_first),
    .bf_wr_last(bf_wr_last),
    .bf_wr_bytes(bf_wr_bytes),
    .bf_wr_err(bf_wr_err),
    .bf_wr_nofree(bf_wr_nofree),
    .lk_rd_valid(lk_rd_valid),
    .lk_rd_cell(lk_rd_cell),
    .lk_rd_side(lk_rd_side),
    .lk_rd_rl(lk_rd_rl),
    .bf_rd_ready(bf_rd_ready),
    .bf_rd_fire(bf_rd_fire),
    .bf_rd_cell(bf_rd_cell),
    .bf_rd_rl(bf_rd_rl),
    .bf_out_valid(bf_out_valid),
    .bf_out_data(bf_out_data),
    .bf_out_side(bf_out_side),
    .bf_out_ecc_err(bf_out_ecc_err),
    .cs_sleep_en(cs_sleep_en),
    .cs_sleep_idle(cs_sleep_idle),
    .cs_tick(cs_tick),
    .bf_bank_sleep(bf_bank_sleep),
    .bf_bank_awake(bf_bank_awake),
    .bf_ev_ecc_corr(bf_ev_ecc_corr),
    .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
    .bf_busy(bf_busy)
  );

  kp_link #(
    .NUM_PORTS(NUM_PORTS)
  ) u_link (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .bf_wr_valid(bf_wr_valid),
    .bf_wr_write(bf_wr_write),
    .bf_wr_cell(bf_wr_cell),
    .bf_wr_port(bf_wr_port),
    .bf_wr_first(bf_wr_first),
    .bf_wr_last(bf_wr_last),
    .bf_wr_bytes(bf_wr_bytes),
    .bf_wr_err(bf_wr_err),
    .bf_wr_nofree(bf_wr_nofree),
    .lk_port_rej(lk_port_rej),
    .lk_fl_avail(lk_fl_avail),
    .lk_fl_head(lk_fl_head),
    .lk_bank_free_nz(lk_bank_free_nz),
    .lk_bank_live(lk_bank_live),
    .bf_bank_sleep(bf_bank_sleep),
    .bf_bank_awake(bf_bank_awake),
    .ad_dec_valid(ad_dec_valid),
    .ad_dec_data(ad_dec_data),
    .ic_vd_valid(ic_vd_valid),
    .ic_vd_data(ic_vd_data),
    .sc_deq_valid(sc_deq_valid),
    .sc_deq_qid(sc_deq_qid),
    .sc_deq_pick(sc_deq_pick),
    .lk_deq_ready(lk_deq_ready),
    .lk_deq_done(lk_deq_done),
    .lk_deq_qid(lk_deq_qid),
    .lk_deq_len(lk_deq_len),
    .sc_rd_room(sc_rd_room),
    .lk_rd_valid(lk_rd_valid),
    .lk_rd_cell(lk_rd_cell),
    .lk_rd_side(lk_rd_side),
    .lk_rd_rl(lk_rd_rl),
    .bf_rd_ready(bf_rd_ready),
    .bf_rd_fire(bf_rd_fire),
    .bf_rd_cell(bf_rd_cell),
    .bf_rd_rl(bf_rd_rl),
    .lk_q_nonempty(lk_q_nonempty),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rel0_qid(lk_rel0_qid),
    .lk_rel0_carve(lk_rel0_carve),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_qid(lk_rel1_qid),
    .lk_rel1_cells(lk_rel1_cells),
    .lk_rel1_carve(lk_rel1_carve),
    .lk_unch_valid(lk_unch_valid),
    .lk_unch_data(lk_unch_data),
    .qc_unch_ready(qc_unch_ready),
    .lk_held_cells(lk_held_cells),
    .lk_used_cells(lk_used_cells),
    .lk_int_parity(lk_int_parity),
    .lk_busy(lk_busy)
  );

  kp_sched #(
    .NUM_PORTS(NUM_PORTS)
  ) u_sched (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .lk_q_nonempty(lk_q_nonempty),
    .sc_deq_valid(sc_deq_valid),
    .sc_deq_qid(sc_deq_qid),
    .sc_deq_pick(sc_deq_pick),
    .lk_deq_ready(lk_deq_ready),
    .lk_deq_done(lk_deq_done),
    .lk_deq_qid(lk_deq_qid),
    .lk_deq_len(lk_deq_len),
    .sc_rd_room(sc_rd_room),
    .lk_rd_valid(lk_rd_valid),
    .lk_rd_side(lk_rd_side),
    .bf_rd_ready(bf_rd_ready),
    .bf_rd_fire(bf_rd_fire),
    .bf_rd_rl(bf_rd_rl),
    .bf_out_valid(bf_out_valid),
    .bf_out_data(bf_out_data),
    .bf_out_side(bf_out_side),
    .bf_out_ecc_err(bf_out_ecc_err),
    .ad_pp_occ_all(ad_pp_occ_all),
    .cs_strict_mask(cs_strict_mask),
    .cs_drr_quantum(cs_drr_quantum),
    .cs_qstopped(cs_qstopped),
    .cs_telem_en(cs_telem_en),
    .host_tdata(host_tdata),
    .host_tkeep(host_tkeep),
    .host_tvalid(host_tvalid),
    .host_tready(host_tready),
    .host_tlast(host_tlast),
    .host_tuser(host_tuser),
    .cr_tdata(cr_tdata),
    .cr_tvalid(cr_tvalid),
    .cr_tready(cr_tready),
    .sc_cr_valid(sc_cr_valid),
    .sc_cr_data(sc_cr_data),
    .qc_cr_ready(qc_cr_ready),
    .sc_ev_host_pkt(sc_ev_host_pkt),
    .sc_busy(sc_busy)
  );

  kp_pfc #(
    .NUM_PORTS(NUM_PORTS),
    .MAC_W(MAC_W)
  ) u_pfc (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .ad_pp_occ(ad_pp_occ),
    .ad_pp_hdrm_nz(ad_pp_hdrm_nz),
    .ad_pp_pending(ad_pp_pending),
    .ad_enq_valid(ad_enq_valid),
    .ad_enq_qid(ad_enq_qid),
    .ad_enq_hdrm(ad_enq_hdrm),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rel0_qid(lk_rel0_qid),
    .cs_floor(cs_floor),
    .cs_xoff(cs_xoff),
    .cs_xon(cs_xon),
    .cs_lossless_mask(cs_lossless_mask),
    .cs_mac_addr(cs_mac_addr),
    .cs_pause_quanta(cs_pause_quanta),
    .cs_refresh(cs_refresh),
    .cs_wd_time(cs_wd_time),
    .cs_tick(cs_tick),
    .pfc_req(pfc_req),
    .pfc_gnt(pfc_gnt),
    .pfc_tdata(pfc_tdata),
    .pfc_tkeep(pfc_tkeep),
    .pfc_tvalid(pfc_tvalid),
    .pfc_tready(pfc_tready),
    .pfc_tlast(pfc_tlast),
    .pf_xoff(pf_xoff),
    .pf_drop_mode(pf_drop_mode),
    .pf_ev(pf_ev),
    .pf_ev_storm(pf_ev_storm),
    .pf_busy(pf_busy)
  );

  kp_pfc_rx #(
    .NUM_PORTS(NUM_PORTS)
  ) u_pfc_rx (
    .clk(clk),
    .rst_n(rst_sync_n),
    .scan_en(scan_en),
    .ig_pause_valid(ig_pause_valid),
    .ig_pause_event(ig_pause_event),
    .cs_pfc_rx_en(cs_pfc_rx_en),
    .cs_pfc_rx_rate(cs_pfc_rx_rate),
    .cs_pfc_rx_limit(cs_pfc_rx_limit),
    .cs_tick(cs_tick),
    .tx_pause(tx_pause),
    .pr_ev_xoff(pr_ev_xoff),
    .pr_stuck(pr_stuck),
    .pr_busy(pr_busy)
  );

  kp_csr_pm #(
    .NUM_PORTS(NUM_PORTS)
  ) u_csr_pm (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_sync_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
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
    .s_axil_arprot(s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .qreqn(qreqn),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .qactive(qactive),
    .irq(irq),
    .mac_rx_tvalid(mac_rx_tvalid),
    .cr_tvalid(cr_tvalid),
    .ig_ev(ig_ev),
    .ic_ev(ic_ev),
    .ad_ev(ad_ev),
    .ad_carve_ev(ad_carve_ev),
    .ad_gev(ad_gev),
    .ad_overrun_ev(ad_overrun_ev),
    .ad_drop_valid(ad_drop_valid),
    .ad_drop_qid(ad_drop_qid),
    .ad_drop_reason(ad_drop_reason),
    .ad_int_lossless(ad_int_lossless),
    .pf_ev(pf_ev),
    .pf_ev_storm(pf_ev_storm),
    .sc_ev_host_pkt(sc_ev_host_pkt),
    .bf_ev_ecc_corr(bf_ev_ecc_corr),
    .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
    .bf_wr_nofree(bf_wr_nofree),
    .lk_int_parity(lk_int_parity),
    .ig_pause_valid(ig_pause_valid),
    .ig_ctrl_ev(ig_ctrl_ev),
    .pr_ev_xoff(pr_ev_xoff),
    .pr_stuck(pr_stuck),
    .pr_pause(tx_pause),
    .ig_busy(ig_busy),
    .pa_busy(pa_busy),
    .ic_busy(ic_busy),
    .ad_busy(ad_busy),
    .bf_busy(bf_busy),
    .lk_busy(lk_busy),
    .sc_busy(sc_busy),
    .pf_busy(pf_busy),
    .pr_busy(pr_busy),
    .lk_used_cells(lk_used_cells),
    .ad_charged(ad_charged),
    .ad_shared_total(ad_shared_total),
    .ad_carve_port_used(ad_carve_port_used),
    .bf_bank_awake(bf_bank_awake),
    .lk_bank_live(lk_bank_live),
    .qc_init_done(qc_init_done),
    .cs_qp_req_valid(cs_qp_req_valid),
    .cs_qp_req_write(cs_qp_req_write),
    .cs_qp_req_idx(cs_qp_req_idx),
    .cs_qp_req_data(cs_qp_req_data),
    .qc_reg_ready(qc_reg_ready),
    .qc_reg_rsp_valid(qc_reg_rsp_valid),
    .qc_reg_rsp_data(qc_reg_rsp_data),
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
    .cs_pfc_rx_en(cs_pfc_rx_en),
    .cs_pfc_rx_rate(cs_pfc_rx_rate),
    .cs_pfc_rx_limit(cs_pfc_rx_limit),
    .cs_telem_en(cs_telem_en),
    .cs_tick(cs_tick),
    .cs_now_us(cs_now_us),
    .cs_rx_hold(cs_rx_hold),
    .cs_qstopped(cs_qstopped),
    .cs_rx_clk_en(cs_rx_clk_en)
  );

endmodule
