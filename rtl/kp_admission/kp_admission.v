module kp_admission (
    clk,
    rst_n,
    scan_en,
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
    lk_rel0_carve,
    lk_rel1_valid,
    lk_rel1_qid,
    lk_rel1_cells,
    lk_rel1_carve,
    lk_held_cells,
    pf_xoff,
    pf_drop_mode,
    cs_lossless_mask,
    cs_headroom,
    cs_carve,
    cs_floor,
    cs_floor_next,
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
    ad_dec_valid,
    ad_dec_data,
    ad_pp_occ,
    ad_pp_occ_all,
    ad_pp_hdrm_nz,
    ad_pp_pending,
    ad_enq_valid,
    ad_enq_qid,
    ad_enq_hdrm,
    ad_charged,
    ad_shared_total,
    ad_carve_port_used,
    ad_carve_ev,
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
    ad_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam MARK_W = 1 + KP_PORT_W;
  localparam MARK_DEPTH = 32;
  localparam DQ_DEPTH = 8;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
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
  input wire lk_rel0_carve;
  input wire lk_rel1_valid;
  input wire [KP_QID_W-1:0] lk_rel1_qid;
  input wire [KP_PKT_CELLS_W-1:0] lk_rel1_cells;
  input wire lk_rel1_carve;
  input wire [KP_CNT_W-1:0] lk_held_cells;
  input wire [NQ-1:0] pf_xoff;
  input wire [NQ-1:0] pf_drop_mode;
  input wire [NQ-1:0] cs_lossless_mask;
  input wire [NUM_PORTS*KP_CNT_W-1:0] cs_headroom;
  input wire [NUM_PORTS*KP_CNT_W-1:0] cs_carve;
  input wire [NQ*KP_CNT_W-1:0] cs_floor;
  input wire [NQ*KP_CNT_W-1:0] cs_floor_next;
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
  output reg ad_dec_valid;
  output reg [KP_DEC_W-1:0] ad_dec_data;
  output wire [NQ*KP_CNT_W-1:0] ad_pp_occ;
  output wire [NQ*KP_CNT_W-1:0] ad_pp_occ_all;
  output wire [NQ-1:0] ad_pp_hdrm_nz;
  output wire [NQ-1:0] ad_pp_pending;
  output wire ad_enq_valid;
  output wire [KP_QID_W-1:0] ad_enq_qid;
  output wire ad_enq_hdrm;
  output wire [KP_CNT_W-1:0] ad_charged;
  output wire [KP_CNT_W-1:0] ad_shared_total;
  output wire [NUM_PORTS*KP_CNT_W-1:0] ad_carve_port_used;
  output wire [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  output wire [KP_CNP_W-1:0] cnp_tdata;
  output wire cnp_tvalid;
  input wire cnp_tready;
  output wire [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  output wire [KP_AD_GEV_W-1:0] ad_gev;
  output reg [NUM_PORTS-1:0] ad_overrun_ev;
  output wire ad_drop_valid;
  output wire [KP_QID_W-1:0] ad_drop_qid;
  output wire [1:0] ad_drop_reason;
  output wire ad_int_lossless;
  output wire ad_busy;

  // stage 2 and 3 links
  wire qc_he_valid_s1;
  wire [KP_HE_W-1:0] qc_he_data_s1;
  wire qc_he_valid_s2;
  wire [KP_HE_W-1:0] qc_he_data_s2;
  wire qc_known_s2;
  wire [KP_QE_OCC_W-1:0] qc_occ_s2;
  wire qc_qp_over_s2;
  wire qc_he_valid_s3;
  wire [KP_HE_W-1:0] qc_he_data_s3;
  wire qc_known_s3;
  wire [KP_QP_GEN_W-1:0] qc_gen_s3;
  wire [KP_PRIO_W-1:0] qc_qprio_s3;
  wire qc_cnp_ok_s3;
  wire qc_busy;
  wire ad_admit_s2;
  wire ad_force_s2;
  wire ad_carve_s2;
  wire [$clog2(NQ)-1:0] ad_qid_s2;
  wire [KP_CNT_W-1:0] ad_qdepth_pre_s2;
  wire [KP_CNT_W-1:0] ad_qdepth_byp_s2;
  wire ad_qdepth_fwd_s2;
  wire ec_cnp_set_s3;
  wire ec_busy;
  wire ec_dec_valid;
  wire [KP_DEC_W-1:0] ec_dec_data;
  wire qc_overrun;

  kp_qpctx u_qpctx (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .pa_he_valid(pa_he_valid),
      .pa_he_data(pa_he_data),
      .qc_overrun(qc_overrun),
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
      .cs_cnp_interval(cs_cnp_interval),
      .cs_now_us(cs_now_us),
      .ad_admit_s2(ad_admit_s2),
      .ad_carve_s2(ad_carve_s2),
      .ec_cnp_set_s3(ec_cnp_set_s3),
      .qc_he_valid_s1(qc_he_valid_s1),
      .qc_he_data_s1(qc_he_data_s1),
      .qc_he_valid_s2(qc_he_valid_s2),
      .qc_he_data_s2(qc_he_data_s2),
      .qc_known_s2(qc_known_s2),
      .qc_occ_s2(qc_occ_s2),
      .qc_qp_over_s2(qc_qp_over_s2),
      .qc_he_valid_s3(qc_he_valid_s3),
      .qc_he_data_s3(qc_he_data_s3),
      .qc_known_s3(qc_known_s3),
      .qc_gen_s3(qc_gen_s3),
      .qc_qprio_s3(qc_qprio_s3),
      .qc_cnp_ok_s3(qc_cnp_ok_s3),
      .qc_gev(ad_gev),
      .qc_busy(qc_busy)
  );

  kp_admit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_admit (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .qc_he_valid_s1(qc_he_valid_s1),
      .qc_he_data_s1(qc_he_data_s1),
      .qc_he_valid_s2(qc_he_valid_s2),
      .qc_he_data_s2(qc_he_data_s2),
      .qc_known_s2(qc_known_s2),
      .qc_qp_over_s2(qc_qp_over_s2),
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
      .cs_shared_pool(cs_shared_pool),
      .ad_admit_s2(ad_admit_s2),
      .ad_force_s2(ad_force_s2),
      .ad_carve_s2(ad_carve_s2),
      .ad_qid_out_s2(ad_qid_s2),
      .ad_qdepth_pre_s2(ad_qdepth_pre_s2),
      .ad_qdepth_byp_s2(ad_qdepth_byp_s2),
      .ad_qdepth_fwd_s2(ad_qdepth_fwd_s2),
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
      .ad_drop_valid(ad_drop_valid),
      .ad_drop_qid(ad_drop_qid),
      .ad_drop_reason(ad_drop_reason),
      .ad_int_lossless(ad_int_lossless)
  );

  kp_ecn #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ecn (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .qc_he_valid_s1(qc_he_valid_s1),
      .qc_he_data_s1(qc_he_data_s1),
      .qc_he_valid_s2(qc_he_valid_s2),
      .ad_qid_s2(ad_qid_s2),
      .qc_occ_s2(qc_occ_s2),
      .ad_admit_s2(ad_admit_s2),
      .ad_force_s2(ad_force_s2),
      .ad_carve_s2(ad_carve_s2),
      .ad_qdepth_pre_s2(ad_qdepth_pre_s2),
      .ad_qdepth_byp_s2(ad_qdepth_byp_s2),
      .ad_qdepth_fwd_s2(ad_qdepth_fwd_s2),
      .cs_ecn_min(cs_ecn_min),
      .cs_ecn_max(cs_ecn_max),
      .cs_ecn_slope(cs_ecn_slope),
      .cs_qp_ecn_min(cs_qp_ecn_min),
      .cs_qp_ecn_max(cs_qp_ecn_max),
      .cs_qp_ecn_slope(cs_qp_ecn_slope),
      .qc_he_valid_s3(qc_he_valid_s3),
      .qc_he_data_s3(qc_he_data_s3),
      .qc_known_s3(qc_known_s3),
      .qc_gen_s3(qc_gen_s3),
      .qc_qprio_s3(qc_qprio_s3),
      .qc_cnp_ok_s3(qc_cnp_ok_s3),
      .ec_cnp_set_s3(ec_cnp_set_s3),
      .ad_dec_valid(ec_dec_valid),
      .ad_dec_data(ec_dec_data),
      .cnp_tdata(cnp_tdata),
      .cnp_tvalid(cnp_tvalid),
      .cnp_tready(cnp_tready),
      .ad_ev(ad_ev),
      .ec_busy(ec_busy)
  );

  // decisions leave in arrival order; an overrun drop has no decision from
  // the pipeline, so a drop is sent in its place and the decisions behind it
  // wait in a short queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire mk_ready;
  wire [$clog2(MARK_DEPTH):0] mk_count;
  wire mk_full;
  wire mk_empty;
  wire dq_ready;
  wire [$clog2(DQ_DEPTH):0] dq_count;
  wire dq_full;
  wire dq_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mk_valid;
  wire [MARK_W-1:0] mk_data;
  wire dq_valid;
  wire [KP_DEC_W-1:0] dq_data;
  wire [KP_PORT_W-1:0] ad_he_port = pa_he_data[KP_HE_PORT_LSB+:KP_PORT_W];

  wire mk_drop = mk_valid && mk_data[KP_PORT_W];
  wire mk_take = mk_valid && !mk_drop;
  wire dq_pop = mk_take && dq_valid;
  wire ec_direct = mk_take && !dq_valid && ec_dec_valid;
  wire dq_push = ec_dec_valid && !ec_direct;
  wire mk_pop = mk_drop || dq_pop || ec_direct;

  kp_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_marks (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(pa_he_valid),
      .wr_ready(mk_ready),
      .wr_data({qc_overrun, ad_he_port}),
      .rd_valid(mk_valid),
      .rd_ready(mk_pop),
      .rd_data(mk_data),
      .count(mk_count),
      .full(mk_full),
      .empty(mk_empty)
  );

  kp_fifo #(
      .WIDTH(KP_DEC_W),
      .DEPTH(DQ_DEPTH)
  ) u_decisions (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(dq_push),
      .wr_ready(dq_ready),
      .wr_data(ec_dec_data),
      .rd_valid(dq_valid),
      .rd_ready(dq_pop),
      .rd_data(dq_data),
      .count(dq_count),
      .full(dq_full),
      .empty(dq_empty)
  );

  always @(*) begin
    ad_dec_valid = mk_pop;
    ad_dec_data  = ec_dec_data;
    if (mk_drop) begin
      ad_dec_data = {KP_DEC_W{1'b0}};
      ad_dec_data[KP_DEC_PORT_LSB+:KP_PORT_W] = mk_data[KP_PORT_W-1:0];
    end else if (dq_valid) begin
      ad_dec_data = dq_data;
    end
  end

  // overrun drops by port, registered with the global event
  genvar op;
  generate
    for (op = 0; op < NUM_PORTS; op = op + 1) begin : g_overrun_ev
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ad_overrun_ev[op] <= 1'b0;
        end else begin
          ad_overrun_ev[op] <= qc_overrun && (ad_he_port == op[KP_PORT_W-1:0]);
        end
      end
    end
  endgenerate

  assign ad_busy = qc_busy || ec_busy || mk_valid;

endmodule
