module kp_ecn (
    clk,
    rst_n,
    scan_en,
    qc_he_valid_s1,
    qc_he_data_s1,
    qc_he_valid_s2,
    ad_qid_s2,
    qc_occ_s2,
    ad_admit_s2,
    ad_force_s2,
    ad_carve_s2,
    ad_qdepth_pre_s2,
    ad_qdepth_byp_s2,
    ad_qdepth_fwd_s2,
    cs_ecn_min,
    cs_ecn_max,
    cs_ecn_slope,
    cs_qp_ecn_min,
    cs_qp_ecn_max,
    cs_qp_ecn_slope,
    qc_he_valid_s3,
    qc_he_data_s3,
    qc_known_s3,
    qc_gen_s3,
    qc_qprio_s3,
    qc_cnp_ok_s3,
    ec_cnp_set_s3,
    ad_dec_valid,
    ad_dec_data,
    cnp_tdata,
    cnp_tvalid,
    cnp_tready,
    ad_ev,
    ec_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam CNT_W = KP_CNT_W;
  localparam PROD_W = KP_CNT_W + KP_SLOPE_W;
  localparam HALF_W = KP_SLOPE_W / 2;
  localparam PART_W = KP_CNT_W + HALF_W;
  localparam SLICE_W = 4;
  localparam SLICES = KP_SLOPE_W / SLICE_W;
  localparam SLICE_PROD_W = KP_CNT_W + SLICE_W;
  localparam CNP_REC_W = KP_CNP_PORT_LSB + KP_PORT_W;
  localparam CNP_FIFO_DEPTH = 4;
  localparam SEL_W = $clog2(NQ);
  localparam PORT_LAST = NUM_PORTS - 1;
  localparam [KP_PORT_W-1:0] PORT_MASK = PORT_LAST[KP_PORT_W-1:0];

  // per-port event bits
  localparam EV_UNKNOWN_QP = KP_PS_DROP_UNKNOWN_QP - KP_PS_DROP_UNKNOWN_QP;
  localparam EV_ADMIT = KP_PS_ADMIT - KP_PS_DROP_UNKNOWN_QP;
  localparam EV_ECN_MARK = KP_PS_ECN_MARK - KP_PS_DROP_UNKNOWN_QP;
  localparam EV_QP_LIMIT_MARK = KP_PS_QP_LIMIT_MARK - KP_PS_DROP_UNKNOWN_QP;
  localparam EV_CNP_REQ = KP_PS_CNP_REQ - KP_PS_DROP_UNKNOWN_QP;
  localparam EV_CNP_DROP = KP_PS_CNP_DROP - KP_PS_DROP_UNKNOWN_QP;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire qc_he_valid_s1;
  // only the queue fields of the stage-1 header are used
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_HE_W-1:0] qc_he_data_s1;
  // verilator lint_on UNUSEDSIGNAL
  input wire qc_he_valid_s2;
  // the stage-2 queue number is watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  input wire [SEL_W-1:0] ad_qid_s2;
  // verilator lint_on UNUSEDSIGNAL
  input wire [KP_QE_OCC_W-1:0] qc_occ_s2;
  input wire ad_admit_s2;
  input wire ad_force_s2;
  input wire ad_carve_s2;
  input wire [CNT_W-1:0] ad_qdepth_pre_s2;
  input wire [CNT_W-1:0] ad_qdepth_byp_s2;
  input wire ad_qdepth_fwd_s2;
  input wire [NQ*CNT_W-1:0] cs_ecn_min;
  input wire [NQ*CNT_W-1:0] cs_ecn_max;
  input wire [NQ*KP_SLOPE_W-1:0] cs_ecn_slope;
  input wire [CNT_W-1:0] cs_qp_ecn_min;
  input wire [CNT_W-1:0] cs_qp_ecn_max;
  input wire [KP_SLOPE_W-1:0] cs_qp_ecn_slope;
  input wire qc_he_valid_s3;
  input wire [KP_HE_W-1:0] qc_he_data_s3;
  input wire qc_known_s3;
  input wire [KP_QP_GEN_W-1:0] qc_gen_s3;
  input wire [KP_PRIO_W-1:0] qc_qprio_s3;
  input wire qc_cnp_ok_s3;
  output wire ec_cnp_set_s3;
  output reg ad_dec_valid;
  output reg [KP_DEC_W-1:0] ad_dec_data;
  output wire [KP_CNP_W-1:0] cnp_tdata;
  output wire cnp_tvalid;
  input wire cnp_tready;
  output reg [NUM_PORTS*KP_AD_EV_W-1:0] ad_ev;
  output wire ec_busy;

  // stage 1: the queue's thresholds, selected a cycle ahead of the subtract
  wire [KP_PORT_W-1:0] ec_port_s1 = qc_he_data_s1[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [KP_PRIO_W-1:0] ec_prio_s1 = qc_he_data_s1[KP_HE_PRIO_LSB+:KP_PRIO_W];
  // the port bits are constant in the one-port build
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_QID_W-1:0] ec_qid_full_s1 = {ec_port_s1, ec_prio_s1};
  // verilator lint_on UNUSEDSIGNAL
  wire [SEL_W-1:0] ec_qid_s1 = ec_qid_full_s1[SEL_W-1:0];

  reg [CNT_W-1:0] ec_q_min_s2;
  reg [CNT_W-1:0] ec_q_max_s2;
  reg [KP_SLOPE_W-1:0] ec_q_slope_s2;
  reg [CNT_W-1:0] ec_qp_min_s2;
  reg [CNT_W-1:0] ec_qp_max_s2;
  reg [KP_SLOPE_W-1:0] ec_qp_slope_s2;
  wire ec_clk_s2;

  kp_clock_gate u_gate_s2 (
      .clk(clk),
      .gate_en(qc_he_valid_s1),
      .test_en(scan_en),
      .gate_clk(ec_clk_s2)
  );

  // The QP thresholds are taken here too, so that every term of a judgement comes from
  // one active register set even when a COMMIT falls between stages 1 and 2.
  always @(posedge ec_clk_s2) begin
    ec_q_min_s2 <= cs_ecn_min[ec_qid_s1*CNT_W+:CNT_W];
    ec_q_max_s2 <= cs_ecn_max[ec_qid_s1*CNT_W+:CNT_W];
    ec_q_slope_s2 <= cs_ecn_slope[ec_qid_s1*KP_SLOPE_W+:KP_SLOPE_W];
    ec_qp_min_s2 <= cs_qp_ecn_min;
    ec_qp_max_s2 <= cs_qp_ecn_max;
    ec_qp_slope_s2 <= cs_qp_ecn_slope;
  end

  // stage 2: depth against min and max

  reg ec_admit_s3;
  reg ec_force_s3;
  reg ec_carve_s3;
  reg ec_q_below_s3;
  reg ec_q_above_s3;
  reg [PART_W-1:0] ec_q_low_s3;
  reg [PART_W-1:0] ec_q_high_s3;
  reg [PROD_W-1:0] ec_q_base_s3;
  reg ec_qp_below_s3;
  reg ec_qp_above_s3;
  reg [SLICES*SLICE_PROD_W-1:0] ec_qp_slices_s3;
  reg [PROD_W-1:0] ec_qp_base_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_admit_s3 <= 1'b0;
      ec_force_s3 <= 1'b0;
    end else begin
      ec_admit_s3 <= ad_admit_s2;
      ec_force_s3 <= ad_force_s2;
    end
  end

  wire ec_clk_s3;

  kp_clock_gate u_gate_s3 (
      .clk(clk),
      .gate_en(qc_he_valid_s2),
      .test_en(scan_en),
      .gate_clk(ec_clk_s3)
  );

  // queue product, split by slope halves that stage 3 adds
  // (d - min) * slope is formed as d * slope - min * slope, and stage 3 takes off the
  // second product, so the late depth goes straight into the multiplier. The two
  // differ only when d is below min, where the judgement does not use the product.
  wire [PROD_W-1:0] ec_q_min_wide_s2 = {{KP_SLOPE_W{1'b0}}, ec_q_min_s2};
  wire [PROD_W-1:0] ec_q_slope_wide_s2 = {{CNT_W{1'b0}}, ec_q_slope_s2};
  wire [PROD_W-1:0] ec_qp_min_wide_s2 = {{KP_SLOPE_W{1'b0}}, ec_qp_min_s2};
  wire [PROD_W-1:0] ec_qp_slope_wide_s2 = {{CNT_W{1'b0}}, ec_qp_slope_s2};
  wire [SLICE_PROD_W-1:0] ec_qp_depth_wide_s2 = {{SLICE_W{1'b0}}, qc_occ_s2};
  wire [PART_W-1:0] ec_q_slope_low_s2 = {{CNT_W{1'b0}}, ec_q_slope_s2[HALF_W-1:0]};
  wire [PART_W-1:0] ec_q_slope_high_s2 = {{CNT_W{1'b0}}, ec_q_slope_s2[KP_SLOPE_W-1:HALF_W]};

  // The queue terms are formed for the depth before the charge ahead and for the
  // forwarded depth, and the forward select picks the results at the registers, so
  // that it does not sit in front of the compares and multipliers.
  wire [2*CNT_W-1:0] ec_q_depth_s2 = {ad_qdepth_byp_s2, ad_qdepth_pre_s2};
  wire [1:0] ec_q_below_cand_s2;
  wire [1:0] ec_q_above_cand_s2;
  wire [2*PART_W-1:0] ec_q_low_cand_s2;
  wire [2*PART_W-1:0] ec_q_high_cand_s2;

  genvar cd;
  generate
    for (cd = 0; cd < 2; cd = cd + 1) begin : g_q_cand
      wire [CNT_W-1:0] depth = ec_q_depth_s2[cd*CNT_W+:CNT_W];
      wire [PART_W-1:0] depth_wide = {{HALF_W{1'b0}}, depth};

      assign ec_q_below_cand_s2[cd] = (depth < ec_q_min_s2);
      assign ec_q_above_cand_s2[cd] = (depth > ec_q_max_s2);
      assign ec_q_low_cand_s2[cd*PART_W+:PART_W] = depth_wide * ec_q_slope_low_s2;
      assign ec_q_high_cand_s2[cd*PART_W+:PART_W] = depth_wide * ec_q_slope_high_s2;
    end
  endgenerate

  // enqueue depth
  // The depth is the one the queue judgement reads, before the packet's own
  // charge. It saturates by an OR of the high bits rather than a compare,
  // because the cap keeps every queue below the 14-bit limit and no traffic
  // would take the compare's arm.
  wire [CNT_W-1:0] ec_enq_occ_s2 = ad_qdepth_fwd_s2 ? ad_qdepth_byp_s2 : ad_qdepth_pre_s2;
  wire ec_enq_over_s2 = |ec_enq_occ_s2[CNT_W-1:KP_DEPTH_W];
  wire [KP_DEPTH_W-1:0] ec_enq_depth_s2 = ec_enq_occ_s2[KP_DEPTH_W-1:0] | {KP_DEPTH_W{ec_enq_over_s2}};
  reg [KP_DEPTH_W-1:0] ec_enq_depth_s3;

  always @(posedge ec_clk_s3) begin
    ec_enq_depth_s3 <= ec_enq_depth_s2;
    ec_carve_s3 <= ad_carve_s2;
    ec_q_below_s3  <= ec_q_below_cand_s2[ad_qdepth_fwd_s2];
    ec_q_above_s3  <= ec_q_above_cand_s2[ad_qdepth_fwd_s2];
    ec_q_low_s3    <= ec_q_low_cand_s2[ad_qdepth_fwd_s2*PART_W+:PART_W];
    ec_q_high_s3   <= ec_q_high_cand_s2[ad_qdepth_fwd_s2*PART_W+:PART_W];
    ec_q_base_s3   <= ec_q_min_wide_s2 * ec_q_slope_wide_s2;
    ec_qp_below_s3 <= (qc_occ_s2 < ec_qp_min_s2);
    ec_qp_above_s3 <= (qc_occ_s2 > ec_qp_max_s2);
    ec_qp_base_s3  <= ec_qp_min_wide_s2 * ec_qp_slope_wide_s2;
  end

  // The QP occupancy comes late from the QP pipeline's forwarding, so its product is
  // split by slope quarters here, and stage 3 adds the quarters and takes the base off.
  genvar sl;
  generate
    for (sl = 0; sl < SLICES; sl = sl + 1) begin : g_qp_slice
      wire [SLICE_PROD_W-1:0] slope = {{CNT_W{1'b0}}, ec_qp_slope_s2[sl*SLICE_W+:SLICE_W]};

      always @(posedge ec_clk_s3) begin
        ec_qp_slices_s3[sl*SLICE_PROD_W+:SLICE_PROD_W] <= ec_qp_depth_wide_s2 * slope;
      end
    end
  endgenerate

  // stage 3: draw and mark
  wire [KP_PORT_W-1:0] ec_port_s3 = qc_he_data_s3[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [1:0] ec_ecn_s3 = qc_he_data_s3[KP_HE_ECN_LSB+:2];
  wire ec_ect_s3 = (ec_ecn_s3 == KP_ECN_ECT0) || (ec_ecn_s3 == KP_ECN_ECT1);
  wire ec_cein_s3 = (ec_ecn_s3 == KP_ECN_CE);
  wire ec_roce_s3 = qc_he_data_s3[KP_HE_ROCE];
  wire ec_draws_s3 = qc_he_valid_s3 && ec_admit_s3 && ec_ect_s3;

  wire [NUM_PORTS*KP_LFSR_W-1:0] ec_lfsr;
  reg [KP_LFSR_W-1:0] ec_draw_s3;
  integer ps;

  always @(*) begin
    ec_draw_s3 = {KP_LFSR_W{1'b0}};
    for (ps = 0; ps < NUM_PORTS; ps = ps + 1) begin
      if (ec_port_s3 == ps[KP_PORT_W-1:0]) begin
        ec_draw_s3 = ec_lfsr[ps*KP_LFSR_W+:KP_LFSR_W];
      end
    end
  end

  genvar pt;
  generate
    for (pt = 0; pt < NUM_PORTS; pt = pt + 1) begin : g_lfsr
      localparam [KP_LFSR_W-1:0] SEED = KP_LFSR_SEED ^ pt;
      reg  [KP_LFSR_W-1:0] state;
      wire [KP_LFSR_W-1:0] next = (state >> 1) ^ (state[0] ? KP_LFSR_POLY : {KP_LFSR_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state <= SEED;
        end else if (ec_draws_s3 && (ec_port_s3 == pt)) begin
          state <= next;
        end
      end

      assign ec_lfsr[pt*KP_LFSR_W+:KP_LFSR_W] = state;
    end
  endgenerate

  wire [PROD_W-1:0] ec_q_prod_s3 = {ec_q_high_s3, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, ec_q_low_s3} - ec_q_base_s3;
  reg [PROD_W-1:0] ec_qp_prod_s3;
  integer sq;

  always @(*) begin
    ec_qp_prod_s3 = {PROD_W{1'b0}} - ec_qp_base_s3;
    for (sq = 0; sq < SLICES; sq = sq + 1) begin
      ec_qp_prod_s3 = ec_qp_prod_s3 +
          ({{(PROD_W - SLICE_PROD_W) {1'b0}}, ec_qp_slices_s3[sq*SLICE_PROD_W+:SLICE_PROD_W]} << (sq * SLICE_W));
    end
  end
  wire [PROD_W-1:0] ec_draw_wide_s3 = {{(PROD_W - KP_LFSR_W) {1'b0}}, ec_draw_s3};
  wire ec_q_judge_s3 = !ec_q_below_s3 && (ec_q_above_s3 || (ec_q_prod_s3 > ec_draw_wide_s3));
  wire ec_qp_judge_s3 = qc_known_s3 && !ec_qp_below_s3 &&
      (ec_qp_above_s3 || (ec_qp_prod_s3 > ec_draw_wide_s3));
  wire ec_mark_s3 = ec_draws_s3 && (ec_q_judge_s3 || ec_qp_judge_s3 || ec_force_s3);

  // cnp request
  wire ec_fifo_ready;
  wire ec_fifo_empty;
  wire ec_cnp_want_s3 = qc_he_valid_s3 && ec_admit_s3 && qc_known_s3 && (ec_mark_s3 || ec_cein_s3) &&
      qc_cnp_ok_s3;
  wire ec_cnp_push_s3 = ec_cnp_want_s3 && ec_fifo_ready;
  wire ec_cnp_drop_s3 = ec_cnp_want_s3 && !ec_fifo_ready;
  wire [CNP_REC_W-1:0] ec_cnp_rec_s3 = {ec_port_s3, qc_he_data_s3[KP_HE_QPN_LSB+:KP_QPN_W]};
  wire [CNP_REC_W-1:0] ec_cnp_head;
  // the count and full flag are watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [$clog2(CNP_FIFO_DEPTH):0] ec_fifo_count;
  wire ec_fifo_full;
  // verilator lint_on UNUSEDSIGNAL

  assign ec_cnp_set_s3 = ec_cnp_push_s3;

  kp_fifo #(
      .WIDTH(CNP_REC_W),
      .DEPTH(CNP_FIFO_DEPTH)
  ) u_cnp_fifo (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(ec_cnp_push_s3),
      .wr_ready(ec_fifo_ready),
      .wr_data(ec_cnp_rec_s3),
      .rd_valid(cnp_tvalid),
      .rd_ready(cnp_tready),
      .rd_data(ec_cnp_head),
      .count(ec_fifo_count),
      .full(ec_fifo_full),
      .empty(ec_fifo_empty)
  );

  assign cnp_tdata = {{(KP_CNP_W - CNP_REC_W) {1'b0}}, ec_cnp_head};

  // decision record
  reg [KP_DEC_W-1:0] ec_dec_s3;
  wire ec_roce_known_s3 = ec_roce_s3 && qc_known_s3;

  always @(*) begin
    ec_dec_s3 = {KP_DEC_W{1'b0}};
    ec_dec_s3[KP_DEC_PORT_LSB+:KP_PORT_W] = qc_he_data_s3[KP_HE_PORT_LSB+:KP_PORT_W];
    ec_dec_s3[KP_DEC_ADMIT] = ec_admit_s3;
    ec_dec_s3[KP_DEC_QPRIO_LSB+:KP_PRIO_W] = qc_qprio_s3;
    ec_dec_s3[KP_DEC_APRIO_LSB+:KP_PRIO_W] = qc_he_data_s3[KP_HE_PRIO_LSB+:KP_PRIO_W];
    ec_dec_s3[KP_DEC_CELLS_LSB+:KP_PKT_CELLS_W] = qc_he_data_s3[KP_HE_CELLS_LSB+:KP_PKT_CELLS_W];
    ec_dec_s3[KP_DEC_ROCE] = ec_roce_s3;
    if (ec_roce_s3) begin
      ec_dec_s3[KP_DEC_QPN_LSB+:KP_QPN_W] = qc_he_data_s3[KP_HE_QPN_LSB+:KP_QPN_W];
      ec_dec_s3[KP_DEC_OPCODE_LSB+:8] = qc_he_data_s3[KP_HE_OPCODE_LSB+:8];
      ec_dec_s3[KP_DEC_PSN_LSB+:24] = qc_he_data_s3[KP_HE_PSN_LSB+:24];
    end
    if (ec_roce_known_s3) begin
      ec_dec_s3[KP_DEC_GEN_LSB+:KP_QP_GEN_W] = qc_gen_s3;
    end
    ec_dec_s3[KP_DEC_CEIN] = ec_cein_s3;
    ec_dec_s3[KP_DEC_MARK] = ec_mark_s3;
    ec_dec_s3[KP_DEC_IPV_LSB+:2] = qc_he_data_s3[KP_HE_IPV_LSB+:2];
    ec_dec_s3[KP_DEC_L3OFF_LSB+:KP_L3OFF_W] = qc_he_data_s3[KP_HE_L3OFF_LSB+:KP_L3OFF_W];
    ec_dec_s3[KP_DEC_QPCHG] = ec_admit_s3 && !ec_carve_s3 && ec_roce_known_s3;
    ec_dec_s3[KP_DEC_ENQD_LSB+:KP_DEPTH_W] = ec_enq_depth_s3;
    ec_dec_s3[KP_DEC_CARVE] = ec_carve_s3;
  end

  // per-port events
  reg [KP_AD_EV_W-1:0] ec_ev_s3;

  always @(*) begin
    ec_ev_s3 = {KP_AD_EV_W{1'b0}};
    ec_ev_s3[EV_UNKNOWN_QP] = ec_roce_s3 && !qc_known_s3;
    ec_ev_s3[EV_ADMIT] = ec_admit_s3;
    ec_ev_s3[EV_ECN_MARK] = ec_mark_s3;
    ec_ev_s3[EV_QP_LIMIT_MARK] = ec_force_s3;
    ec_ev_s3[EV_CNP_REQ] = ec_cnp_push_s3;
    ec_ev_s3[EV_CNP_DROP] = ec_cnp_drop_s3;
  end

  wire ec_clk_s4;

  kp_clock_gate u_gate_s4 (
      .clk(clk),
      .gate_en(qc_he_valid_s3),
      .test_en(scan_en),
      .gate_clk(ec_clk_s4)
  );

  always @(posedge ec_clk_s4) begin
    ad_dec_data <= ec_dec_s3;
  end

  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_dec_valid <= 1'b0;
      ad_ev <= {(NUM_PORTS * KP_AD_EV_W) {1'b0}};
    end else begin
      ad_dec_valid <= qc_he_valid_s3;
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        ad_ev[p*KP_AD_EV_W+:KP_AD_EV_W] <= (qc_he_valid_s3 && (ec_port_s3 == p[KP_PORT_W-1:0])) ?
            ec_ev_s3 : {KP_AD_EV_W{1'b0}};
      end
    end
  end

  assign ec_busy = qc_he_valid_s3 || ad_dec_valid || !ec_fifo_empty;

endmodule
