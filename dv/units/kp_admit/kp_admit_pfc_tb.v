module kp_admit_pfc_tb (
    clk,
    rst_n,
    pa_he_valid,
    pa_he_data,
    lk_unch_valid,
    lk_unch_data,
    qc_unch_ready,
    sc_cr_valid,
    sc_cr_data,
    qc_cr_ready,
    cs_qp_req_valid,
    cs_qp_req_write,
    cs_qp_req_idx,
    cs_qp_req_data,
    qc_reg_ready,
    qc_reg_rsp_valid,
    qc_reg_rsp_data,
    qc_init_done,
    lk_rel0_valid,
    lk_rel0_qid,
    lk_rel1_valid,
    lk_rel1_qid,
    lk_rel1_cells,
    lk_rel0_carve,
    lk_rel1_carve,
    lk_held_cells,
    pf_xoff,
    pf_drop_mode,
    cs_lossless_mask,
    cs_headroom,
    cs_carve,
    cs_floor,
    cs_alpha,
    cs_ecn_min,
    cs_ecn_max,
    cs_ecn_slope,
    cs_shared_pool,
    cs_qp_ecn_min,
    cs_qp_ecn_max,
    cs_qp_ecn_slope,
    cs_cnp_interval,
    cs_now_us,
    cs_xoff,
    cs_xon,
    ad_dec_valid,
    ad_dec_data,
    ad_pp_occ,
    ad_pp_occ_all,
    ad_shared_total,
    ad_carve_port_used,
    ad_carve_ev,
    ad_pp_hdrm_nz,
    ad_pp_pending,
    ad_enq_valid,
    ad_enq_qid,
    ad_enq_hdrm,
    ad_charged,
    cnp_tdata,
    cnp_tvalid,
    cnp_tready,
    ad_ev,
    ad_gev,
    ad_overrun_ev,
    ad_drop_valid,
    ad_drop_qid,
    ad_drop_reason,
    ad_int_lossless,
    ad_busy,
    pfc_xoff
);

  parameter NUM_PORTS = 1;
  parameter MAC_W = 512;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam KEEP_W = MAC_W / 8;

  input wire clk;
  input wire rst_n;
  input wire pa_he_valid;
  input wire [KP_HE_W-1:0] pa_he_data;
  input wire lk_unch_valid;
  input wire [KP_UN_W-1:0] lk_unch_data;
  output wire qc_unch_ready;
  input wire sc_cr_valid;
  input wire [KP_CR_W-1:0] sc_cr_data;
  output wire qc_cr_ready;
  input wire cs_qp_req_valid;
  input wire cs_qp_req_write;
  input wire [KP_QP_IDX_W-1:0] cs_qp_req_idx;
  input wire [KP_QP_ENTRY_W-1:0] cs_qp_req_data;
  output wire qc_reg_ready;
  output wire qc_reg_rsp_valid;
  output wire [KP_QP_ENTRY_W-1:0] qc_reg_rsp_data;
  output wire qc_init_done;
  input wire lk_rel0_valid;
  input wire [KP_QID_W-1:0] lk_rel0_qid;
  input wire lk_rel1_valid;
  input wire [KP_QID_W-1:0] lk_rel1_qid;
  input wire [KP_PKT_CELLS_W-1:0] lk_rel1_cells;
  input wire lk_rel0_carve;
  input wire lk_rel1_carve;
  input wire [KP_CNT_W-1:0] lk_held_cells;
  // verilator lint_off UNUSEDSIGNAL
  input wire [NQ-1:0] pf_xoff;
  input wire [NQ-1:0] pf_drop_mode;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NQ-1:0] cs_lossless_mask;
  input wire [NUM_PORTS*KP_CNT_W-1:0] cs_headroom;
  input wire [NUM_PORTS*KP_CNT_W-1:0] cs_carve;
  input wire [NQ*KP_CNT_W-1:0] cs_floor;
  input wire [NQ*KP_ALPHA_W-1:0] cs_alpha;
  input wire [NQ*KP_CNT_W-1:0] cs_ecn_min;
  input wire [NQ*KP_CNT_W-1:0] cs_ecn_max;
  input wire [NQ*KP_SLOPE_W-1:0] cs_ecn_slope;
  input wire [KP_CNT_W-1:0] cs_shared_pool;
  input wire [KP_CNT_W-1:0] cs_qp_ecn_min;
  input wire [KP_CNT_W-1:0] cs_qp_ecn_max;
  input wire [KP_SLOPE_W-1:0] cs_qp_ecn_slope;
  input wire [KP_CNP_TIME_W-1:0] cs_cnp_interval;
  input wire [KP_TIME_W-1:0] cs_now_us;
  input wire [NQ*KP_CNT_W-1:0] cs_xoff;
  input wire [NQ*KP_CNT_W-1:0] cs_xon;
  output wire ad_dec_valid;
  output wire [KP_DEC_W-1:0] ad_dec_data;
  output wire [NQ*KP_CNT_W-1:0] ad_pp_occ;
  output wire [NQ*KP_CNT_W-1:0] ad_pp_occ_all;
  output wire [KP_CNT_W-1:0] ad_shared_total;
  output wire [NUM_PORTS*KP_CNT_W-1:0] ad_carve_port_used;
  output wire [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  output wire [NQ-1:0] ad_pp_hdrm_nz;
  output wire [NQ-1:0] ad_pp_pending;
  output wire ad_enq_valid;
  output wire [KP_QID_W-1:0] ad_enq_qid;
  output wire ad_enq_hdrm;
  output wire [KP_CNT_W-1:0] ad_charged;
  output wire [KP_CNP_W-1:0] cnp_tdata;
  output wire cnp_tvalid;
  input wire cnp_tready;
  output wire [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  output wire [KP_AD_GEV_W-1:0] ad_gev;
  output wire [NUM_PORTS-1:0] ad_overrun_ev;
  output wire ad_drop_valid;
  output wire [KP_QID_W-1:0] ad_drop_qid;
  output wire [1:0] ad_drop_reason;
  output wire ad_int_lossless;
  output wire ad_busy;
  output wire [NQ-1:0] pfc_xoff;

  // The pause state comes from the PFC unit, as in kp_top. The pf_xoff and
  // pf_drop_mode ports take the bench's own drive and go nowhere.
  wire [NQ-1:0] pfc_drop_mode;
  wire [NUM_PORTS-1:0] pfc_req;
  // verilator lint_off UNUSEDSIGNAL
  wire [NUM_PORTS*MAC_W-1:0] pfc_tdata;
  wire [NUM_PORTS*KEEP_W-1:0] pfc_tkeep;
  wire [NUM_PORTS-1:0] pfc_tvalid;
  wire [NUM_PORTS-1:0] pfc_tlast;
  wire [NUM_PORTS*KP_PF_EV_W-1:0] pf_ev;
  wire pf_ev_storm;
  wire [NUM_PORTS-1:0] pf_busy;
  // verilator lint_on UNUSEDSIGNAL

  kp_admission #(
      .NUM_PORTS(NUM_PORTS)
  ) u_admission (
      .clk(clk),
      .scan_en(1'b0),
      .rst_n(rst_n),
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
      .pf_xoff(pfc_xoff),
      .pf_drop_mode(pfc_drop_mode),
      .cs_lossless_mask(cs_lossless_mask),
      .cs_headroom(cs_headroom),
      .cs_carve(cs_carve),
      .cs_floor(cs_floor),
      .cs_floor_next(cs_floor),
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

  // every request is granted at once and every beat taken, with the
  // watchdog off and the refresh long
  kp_pfc #(
      .NUM_PORTS(NUM_PORTS),
      .MAC_W(MAC_W)
  ) u_pfc (
      .clk(clk),
      .scan_en(1'b0),
      .rst_n(rst_n),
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
      .cs_mac_addr({(NUM_PORTS * 48) {1'b0}}),
      .cs_pause_quanta({NUM_PORTS{16'hffff}}),
      .cs_refresh({NUM_PORTS{20'd4096}}),
      .cs_wd_time({KP_TIME_W{1'b0}}),
      .cs_tick(1'b0),
      .pfc_req(pfc_req),
      .pfc_gnt(pfc_req),
      .pfc_tdata(pfc_tdata),
      .pfc_tkeep(pfc_tkeep),
      .pfc_tvalid(pfc_tvalid),
      .pfc_tready({NUM_PORTS{1'b1}}),
      .pfc_tlast(pfc_tlast),
      .pf_xoff(pfc_xoff),
      .pf_drop_mode(pfc_drop_mode),
      .pf_ev(pf_ev),
      .pf_ev_storm(pf_ev_storm),
      .pf_busy(pf_busy)
  );

endmodule
