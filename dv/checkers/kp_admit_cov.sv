module kp_admit_cov #(
    parameter int NQ = 8,
    parameter int PORT_W = 2,
    parameter int ALPHA_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic qc_he_valid_s2,
    input logic ad_roce_s2,
    input logic qc_known_s2,
    input logic ad_lossless_s2,
    input logic ad_qp_over_s2,
    input logic ad_admit,
    input logic ad_to_hdrm,
    input logic ad_excess_zero_s2,
    input logic [1:0] ad_reason,
    input logic [$clog2(NQ)-1:0] ad_sel_s2,
    input logic [NQ*ALPHA_W-1:0] cs_alpha,
    input logic [PORT_W-1:0] ad_port_s2,
    input logic ad_readrsp_s2,
    input logic ad_charge_s2,
    input logic ad_charge_carve,
    input logic ad_carve_miss_s2,
    input logic lk_rel0_valid,
    input logic lk_rel0_carve,
    input logic lk_rel1_valid,
    input logic lk_rel1_carve
);

  localparam int UNKNOWN_QP = 0;
  localparam int DROPMODE = 1;
  localparam int CAP = 2;
  localparam int QP_LIMIT = 3;
  localparam int POOL = 4;
  localparam int FLOOR = 5;
  localparam int SHARED = 6;
  localparam int HEADROOM = 7;
  localparam int CARVE = 8;

  // drop reasons as the statistics number them
  localparam logic [1:0] REASON_POOL = 2'd0;
  localparam logic [1:0] REASON_CAP = 2'd1;
  localparam logic [1:0] REASON_QPLIMIT = 2'd2;

  // a lossy frame over its QP limit is dropped, a lossless one is admitted and marked
  covergroup cg_admit_lossy with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins unknown_qp = {UNKNOWN_QP};
      bins cap = {CAP};
      bins qp_limit = {QP_LIMIT};
      bins pool = {POOL};
      bins floor = {FLOOR};
      bins shared = {SHARED};
      bins carve = {CARVE};
    }
  endgroup

  covergroup cg_admit_lossless with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins unknown_qp = {UNKNOWN_QP};
      bins dropmode = {DROPMODE};
      bins cap = {CAP};
      bins qp_limit = {QP_LIMIT};
      bins pool = {POOL};
      bins floor = {FLOOR};
      bins shared = {SHARED};
      bins headroom = {HEADROOM};
      bins carve = {CARVE};
    }
  endgroup

  // the carve check of a READ response, and whether a miss is counted
  covergroup cg_carve_check with function sample (bit hit, bit counted);
    cp_result: coverpoint {hit, counted} {
      bins hit = {2'b10};
      bins miss = {2'b01};
      bins miss_carve_zero = {2'b00};
    }
  endgroup

  // admitted decisions in back-to-back cycles, carved or not, of one queue
  // or of two queues of one port
  covergroup cg_carve_pair with function sample (bit same_queue, bit first_carved, bit second_carved);
    cp_place: coverpoint same_queue {
      bins queue = {1'b1};
      bins port = {1'b0};
    }
    cp_order: coverpoint {first_carved, second_carved} {
      bins carve_pool = {2'b10};
      bins pool_carve = {2'b01};
      bins carve_carve = {2'b11};
    }
    x_place_order: cross cp_place, cp_order;
  endgroup

  // carved releases, a single cell, a counted one and both in one cycle
  covergroup cg_carve_release with function sample (bit single, bit counted);
    cp_kind: coverpoint {single, counted} {
      bins single = {2'b10};
      bins counted = {2'b01};
      bins both = {2'b11};
    }
  endgroup

  // shared pool charges by the sign of the queue's ALPHA
  covergroup cg_admit_alpha with function sample (int sign, bit lossless);
    cp_sign: coverpoint sign {
      bins negative = {-1};
      bins zero = {0};
      bins positive = {1};
    }
    cp_kind: coverpoint lossless {
      bins lossy = {1'b0};
      bins lossless = {1'b1};
    }
    x_sign_kind: cross cp_sign, cp_kind;
  endgroup

  cg_admit_lossy u_lossy = new();
  cg_admit_lossless u_lossless = new();
  cg_admit_alpha u_alpha = new();
  cg_carve_check u_carve_check = new();
  cg_carve_pair u_carve_pair = new();
  cg_carve_release u_carve_release = new();

  logic last_admit;
  logic last_carve;
  logic [$clog2(NQ)-1:0] last_sel;
  logic [PORT_W-1:0] last_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_admit <= 1'b0;
      last_carve <= 1'b0;
    end else begin
      last_admit <= ad_charge_s2;
      last_carve <= ad_charge_carve;
    end
  end

  always_ff @(posedge clk) begin
    last_sel  <= ad_sel_s2;
    last_port <= ad_port_s2;
  end

  logic signed [ALPHA_W-1:0] alpha;
  int outcome;
  int sign;

  assign alpha = cs_alpha[ad_sel_s2*ALPHA_W+:ALPHA_W];

  always_comb begin
    if (ad_roce_s2 && !qc_known_s2) outcome = UNKNOWN_QP;
    else if (!ad_admit && ad_reason == REASON_POOL) outcome = POOL;
    else if (!ad_admit && ad_reason == REASON_CAP) outcome = CAP;
    else if (!ad_admit && ad_reason == REASON_QPLIMIT) outcome = QP_LIMIT;
    else if (!ad_admit) outcome = DROPMODE;
    else if (ad_charge_carve) outcome = CARVE;
    else if (ad_qp_over_s2) outcome = QP_LIMIT;
    else if (ad_to_hdrm) outcome = HEADROOM;
    else if (ad_excess_zero_s2) outcome = FLOOR;
    else outcome = SHARED;
  end

  always_comb begin
    if (alpha < 0) sign = -1;
    else if (alpha == 0) sign = 0;
    else sign = 1;
  end

  always @(posedge clk) begin
    if (rst_n && qc_he_valid_s2) begin
      if (ad_lossless_s2) u_lossless.sample(outcome);
      else u_lossy.sample(outcome);
      if (ad_admit && !ad_charge_carve && !ad_to_hdrm && !ad_excess_zero_s2) u_alpha.sample(sign, ad_lossless_s2);
      if (ad_charge_carve || ad_carve_miss_s2) u_carve_check.sample(ad_charge_carve, ad_carve_miss_s2);
      else if (ad_readrsp_s2 && ad_admit) u_carve_check.sample(1'b0, 1'b0);
      if (ad_charge_s2 && last_admit && (last_carve || ad_charge_carve) && (last_port == ad_port_s2))
        u_carve_pair.sample(last_sel == ad_sel_s2, last_carve, ad_charge_carve);
    end
    if (rst_n && ((lk_rel0_valid && lk_rel0_carve) || (lk_rel1_valid && lk_rel1_carve)))
      u_carve_release.sample(lk_rel0_valid && lk_rel0_carve, lk_rel1_valid && lk_rel1_carve);
  end

endmodule

bind kp_admit kp_admit_cov #(
    .NQ(NQ),
    .PORT_W(KP_PORT_W),
    .ALPHA_W(KP_ALPHA_W)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .qc_he_valid_s2(qc_he_valid_s2),
    .ad_roce_s2(ad_roce_s2),
    .qc_known_s2(qc_known_s2),
    .ad_lossless_s2(ad_lossless_s2),
    .ad_qp_over_s2(qc_qp_over_s2),
    .ad_admit(u_decide.ad_admit),
    .ad_to_hdrm(u_decide.ad_to_hdrm),
    .ad_excess_zero_s2(u_decide.ad_excess_zero_s2),
    .ad_reason(u_decide.ad_reason),
    .ad_sel_s2(ad_sel_s2),
    .cs_alpha(cs_alpha),
    .ad_port_s2(ad_port_s2),
    .ad_readrsp_s2(ad_readrsp_s2),
    .ad_charge_s2(ad_charge_s2),
    .ad_charge_carve(ad_charge_carve),
    .ad_carve_miss_s2(ad_carve_miss_s2),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rel0_carve(lk_rel0_carve),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_carve(lk_rel1_carve)
);
