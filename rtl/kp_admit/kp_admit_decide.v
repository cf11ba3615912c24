module kp_admit_decide (
    clk,
    rst_n,
    qc_he_valid_s2,
    qc_known_s2,
    qc_qp_over_s2,
    ad_roce_s2,
    ad_readrsp_s2,
    ad_qid_s2,
    ad_cells_s2,
    ad_dropmode_s2,
    ad_xoff_s2,
    ad_lossless_s2,
    ad_cap_room_s2,
    ad_headroom_s2,
    ad_carve_size_s2,
    ad_excess_s2,
    ad_excess_pre_s2,
    ad_excess_byp_s2,
    ad_key_pre_s2,
    ad_key_byp_s2,
    ad_byp_any_s2,
    ad_byp_port_s2,
    ad_hdrm_port_used_pre_s2,
    ad_hdrm_port_used_byp_s2,
    ad_byp_carve_s2,
    ad_carve_room_pre_s2,
    ad_carve_room_byp_s2,
    ad_rel_shared1,
    ad_rel_shared0,
    ad_rel_total_q,
    lk_held_cells,
    cs_shared_pool,
    ad_charge_s2,
    ad_charge_pool,
    ad_charge_shared,
    ad_charge_hdrm,
    ad_charge_carve,
    ad_carve_miss_s2,
    ad_shared_total,
    ad_charged_total,
    ad_enq_valid,
    ad_enq_qid,
    ad_enq_hdrm,
    ad_drop_valid,
    ad_drop_qid,
    ad_drop_reason,
    ad_int_lossless
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_admit_params.vh"
  // verilator lint_on UNUSEDPARAM


  input wire clk;
  input wire rst_n;
  input wire qc_he_valid_s2;
  input wire qc_known_s2;
  input wire qc_qp_over_s2;
  input wire ad_roce_s2;
  input wire ad_readrsp_s2;
  input wire [KP_QID_W-1:0] ad_qid_s2;
  input wire [CELLS_W-1:0] ad_cells_s2;
  input wire ad_dropmode_s2;
  input wire ad_xoff_s2;
  input wire ad_lossless_s2;
  input wire [WIDE_W-1:0] ad_cap_room_s2;
  input wire [CNT_W-1:0] ad_headroom_s2;
  input wire [CNT_W-1:0] ad_carve_size_s2;
  input wire [CELLS_W-1:0] ad_excess_s2;
  input wire [CELLS_W-1:0] ad_excess_pre_s2;
  input wire [CELLS_W-1:0] ad_excess_byp_s2;
  input wire [KEY_W:0] ad_key_pre_s2;
  input wire [KEY_W:0] ad_key_byp_s2;
  input wire ad_byp_any_s2;
  input wire ad_byp_port_s2;
  input wire [CNT_W-1:0] ad_hdrm_port_used_pre_s2;
  input wire [CNT_W-1:0] ad_hdrm_port_used_byp_s2;
  input wire ad_byp_carve_s2;
  input wire [CNT_W:0] ad_carve_room_pre_s2;
  input wire [CNT_W:0] ad_carve_room_byp_s2;
  input wire [COUNT_W-1:0] ad_rel_shared1;
  input wire ad_rel_shared0;
  input wire [COUNT_W-1:0] ad_rel_total_q;
  input wire [CNT_W-1:0] lk_held_cells;
  input wire [CNT_W-1:0] cs_shared_pool;
  output wire ad_charge_s2;
  output wire ad_charge_pool;
  output wire ad_charge_shared;
  output wire ad_charge_hdrm;
  output wire ad_charge_carve;
  output wire ad_carve_miss_s2;
  output reg [CNT_W-1:0] ad_shared_total;
  output reg [CNT_W-1:0] ad_charged_total;
  output reg ad_enq_valid;
  output reg [KP_QID_W-1:0] ad_enq_qid;
  output reg ad_enq_hdrm;
  output reg ad_drop_valid;
  output reg [KP_QID_W-1:0] ad_drop_qid;
  output reg [1:0] ad_drop_reason;
  output reg ad_int_lossless;

  // verilator lint_off UNUSEDSIGNAL
  `include "kp_admit_func.vh"
  // verilator lint_on UNUSEDSIGNAL

  wire ad_excess_zero_s2 = (ad_excess_s2 == {CELLS_W{1'b0}});

  // cap, against the room left for this charge
  wire [WIDE_W-1:0] ad_cap_sum_s2 = {2'b00, ad_charged_total} + {2'b00, lk_held_cells};
  wire ad_cap_fail_s2 = (ad_cap_sum_s2 > ad_cap_room_s2);

  // shared pool with the dynamic threshold
  // The check is made for both candidates and the forward select comes
  // last, so the select and its fan-out stay off the carry chain of the loop
  // through the shared total.
  wire ad_shared_ok_pre_s2 = shared_check(ad_shared_total, cs_shared_pool, ad_excess_pre_s2, ad_key_pre_s2);
  wire ad_shared_ok_byp_s2 = shared_check(ad_shared_total, cs_shared_pool, ad_excess_byp_s2, ad_key_byp_s2);
  wire ad_shared_ok_s2 = ad_byp_any_s2 ? ad_shared_ok_byp_s2 : ad_shared_ok_pre_s2;

  // headroom, against the room left in the port, for the same candidates
  wire [CNT_W:0] ad_room_pre_s2 = {1'b0, ad_headroom_s2} - {1'b0, ad_hdrm_port_used_pre_s2};
  wire [CNT_W:0] ad_room_byp_s2 = {1'b0, ad_headroom_s2} - {1'b0, ad_hdrm_port_used_byp_s2};
  wire ad_hdrm_pre_s2 = !ad_room_pre_s2[CNT_W] &&
      ({{(CNT_W - CELLS_W) {1'b0}}, ad_excess_pre_s2} <= ad_room_pre_s2[CNT_W-1:0]);
  wire ad_hdrm_port_s2 = !ad_room_byp_s2[CNT_W] &&
      ({{(CNT_W - CELLS_W) {1'b0}}, ad_excess_pre_s2} <= ad_room_byp_s2[CNT_W-1:0]);
  wire ad_hdrm_byp_s2 = !ad_room_byp_s2[CNT_W] &&
      ({{(CNT_W - CELLS_W) {1'b0}}, ad_excess_byp_s2} <= ad_room_byp_s2[CNT_W-1:0]);
  wire ad_hdrm_ok_s2 = ad_byp_any_s2 ? ad_hdrm_byp_s2 : ad_byp_port_s2 ? ad_hdrm_port_s2 : ad_hdrm_pre_s2;

  // carve of the port, against the room each candidate of its count leaves
  wire [CNT_W-1:0] ad_carve_cells_s2 = {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2};
  wire ad_carve_fit_pre_s2 = !ad_carve_room_pre_s2[CNT_W] &&
      (ad_carve_cells_s2 <= ad_carve_room_pre_s2[CNT_W-1:0]);
  wire ad_carve_fit_byp_s2 = !ad_carve_room_byp_s2[CNT_W] &&
      (ad_carve_cells_s2 <= ad_carve_room_byp_s2[CNT_W-1:0]);
  wire ad_carve_fit_s2 = ad_byp_carve_s2 ? ad_carve_fit_byp_s2 : ad_carve_fit_pre_s2;
  wire ad_carve_hit_s2 = ad_readrsp_s2 && ad_carve_fit_s2;

  // decision
  reg ad_admit;
  reg ad_to_carve;
  reg ad_to_hdrm;
  reg ad_counted_drop;
  reg [1:0] ad_reason;
  reg ad_lossless_drop;

  always @(*) begin
    ad_admit = 1'b0;
    ad_to_carve = 1'b0;
    ad_to_hdrm = 1'b0;
    ad_counted_drop = 1'b0;
    ad_reason = KP_DR_POOL;
    ad_lossless_drop = 1'b0;
    if (ad_roce_s2 && !qc_known_s2) begin
      ad_admit = 1'b0;
    end else if (ad_dropmode_s2) begin
      ad_counted_drop = 1'b1;
      ad_reason = KP_DR_DROPMODE;
    end else if (ad_cap_fail_s2) begin
      ad_counted_drop = 1'b1;
      ad_reason = KP_DR_CAP;
      ad_lossless_drop = ad_lossless_s2;
    end else if (ad_carve_hit_s2) begin
      ad_admit = 1'b1;
      ad_to_carve = 1'b1;
    end else if (qc_qp_over_s2 && !ad_lossless_s2) begin
      ad_counted_drop = 1'b1;
      ad_reason = KP_DR_QPLIMIT;
    end else if (ad_shared_ok_s2 && !(ad_lossless_s2 && ad_xoff_s2)) begin
      ad_admit = 1'b1;
    end else if (ad_lossless_s2 && ad_hdrm_ok_s2) begin
      ad_admit   = 1'b1;
      ad_to_hdrm = 1'b1;
    end else begin
      ad_counted_drop = 1'b1;
      ad_reason = KP_DR_POOL;
      ad_lossless_drop = ad_lossless_s2;
    end
  end

  assign ad_charge_s2 = qc_he_valid_s2 && ad_admit;
  assign ad_charge_carve = ad_charge_s2 && ad_to_carve;
  assign ad_charge_pool = ad_charge_s2 && !ad_to_carve;
  assign ad_charge_shared = ad_charge_pool && !ad_to_hdrm;
  assign ad_charge_hdrm = ad_charge_pool && ad_to_hdrm;

  // a READ response past the cap that does not fit, counted while the carve is set
  wire ad_carve_reach_s2 = !(ad_roce_s2 && !qc_known_s2) && !ad_dropmode_s2 && !ad_cap_fail_s2;
  assign ad_carve_miss_s2 = qc_he_valid_s2 && ad_carve_reach_s2 && ad_readrsp_s2 && !ad_carve_fit_s2 &&
      (ad_carve_size_s2 != {CNT_W{1'b0}});

  // The shared total takes its own copy of the shared charge, to keep the
  // fan-out of the decision off its loop.
  wire ad_total_early_ok = qc_he_valid_s2 && !(ad_roce_s2 && !qc_known_s2) && !ad_dropmode_s2 &&
      !ad_cap_fail_s2 && !ad_carve_hit_s2 && !(qc_qp_over_s2 && !ad_lossless_s2) && !(ad_lossless_s2 && ad_xoff_s2);
  wire ad_total_shared_ok = ad_byp_any_s2 ? ad_shared_ok_byp_s2 : ad_shared_ok_pre_s2;
  wire ad_total_charge = ad_total_early_ok && ad_total_shared_ok;

  // totals
  wire [CNT_W-1:0] ad_total_less1 = {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_shared1};
  wire [CNT_W-1:0] ad_total_less0 = {{(CNT_W - 1) {1'b0}}, ad_rel_shared0};
  wire [CNT_W-1:0] ad_total_rel = ad_shared_total - ad_total_less1 - ad_total_less0;
  wire [CNT_W-1:0] ad_total_chg_pre = ad_shared_total + {{(CNT_W - CELLS_W) {1'b0}}, ad_excess_pre_s2} -
      ad_total_less1 - ad_total_less0;
  wire [CNT_W-1:0] ad_total_chg_byp = ad_shared_total + {{(CNT_W - CELLS_W) {1'b0}}, ad_excess_byp_s2} -
      ad_total_less1 - ad_total_less0;
  wire [CNT_W-1:0] ad_total_chg = ad_byp_any_s2 ? ad_total_chg_byp : ad_total_chg_pre;
  wire [CNT_W-1:0] ad_charged_rel = ad_charged_total - {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_total_q};
  wire [CNT_W-1:0] ad_charged_chg = ad_charged_total + {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2} -
      {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_total_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_shared_total  <= {CNT_W{1'b0}};
      ad_charged_total <= {CNT_W{1'b0}};
    end else begin
      ad_shared_total  <= ad_total_charge ? ad_total_chg : ad_total_rel;
      ad_charged_total <= ad_charge_s2 ? ad_charged_chg : ad_charged_rel;
    end
  end

  // enqueue and drop reports, visible with the charge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_enq_valid <= 1'b0;
      ad_enq_qid <= {KP_QID_W{1'b0}};
      ad_enq_hdrm <= 1'b0;
      ad_drop_valid <= 1'b0;
      ad_drop_qid <= {KP_QID_W{1'b0}};
      ad_drop_reason <= 2'd0;
      ad_int_lossless <= 1'b0;
    end else begin
      ad_enq_valid <= ad_charge_pool;
      ad_enq_qid <= ad_qid_s2;
      ad_enq_hdrm <= ad_to_hdrm && !ad_excess_zero_s2;
      ad_drop_valid <= qc_he_valid_s2 && ad_counted_drop;
      ad_drop_qid <= ad_qid_s2;
      ad_drop_reason <= ad_reason;
      ad_int_lossless <= qc_he_valid_s2 && ad_lossless_drop;
    end
  end

endmodule
