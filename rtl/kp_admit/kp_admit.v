module kp_admit (
    clk,
    rst_n,
    qc_he_valid_s1,
    qc_he_data_s1,
    qc_he_valid_s2,
    qc_he_data_s2,
    qc_known_s2,
    qc_qp_over_s2,
    lk_rel0_valid,
    lk_rel0_qid,
    lk_rel1_valid,
    lk_rel1_qid,
    lk_rel1_cells,
    lk_held_cells,
    pf_xoff,
    pf_drop_mode,
    cs_lossless_mask,
    cs_headroom,
    cs_floor,
    cs_alpha,
    cs_shared_pool,
    ad_admit_s2,
    ad_force_s2,
    ad_qid_out_s2,
    ad_qdepth_s2,
    ad_pp_occ,
    ad_pp_hdrm_nz,
    ad_enq_valid,
    ad_enq_qid,
    ad_enq_hdrm,
    ad_charged,
    ad_drop_valid,
    ad_drop_qid,
    ad_drop_reason,
    ad_int_lossless
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam CNT_W = KP_CNT_W;
  localparam N_W = KP_PKT_CELLS_W;
  localparam K_W = N_W + 1;
  localparam SPLIT_W = N_W;
  localparam OVR_W = CNT_W + 3;
  localparam WIDE_W = CNT_W + 2;
  localparam KEY_W = CNT_W + 9;
  localparam SUM_W = KEY_W + 2;
  localparam [WIDE_W-1:0] CAP_LIMIT = KP_NUM_CELLS - KP_PREADMIT_MARGIN;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam PORT_LAST = NUM_PORTS - 1;
  localparam [KP_PORT_W-1:0] PORT_MASK = PORT_LAST[KP_PORT_W-1:0];
  localparam SEL_W = $clog2(NQ);

  input wire clk;
  input wire rst_n;
  input wire qc_he_valid_s1;
  // stage 1 reads only the queue and the charge
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_HE_W-1:0] qc_he_data_s1;
  // verilator lint_on UNUSEDSIGNAL
  input wire qc_he_valid_s2;
  input wire [KP_HE_W-1:0] qc_he_data_s2;
  input wire qc_known_s2;
  input wire qc_qp_over_s2;
  input wire lk_rel0_valid;
  input wire [KP_QID_W-1:0] lk_rel0_qid;
  input wire lk_rel1_valid;
  input wire [KP_QID_W-1:0] lk_rel1_qid;
  input wire [N_W-1:0] lk_rel1_cells;
  input wire [CNT_W-1:0] lk_held_cells;
  input wire [NQ-1:0] pf_xoff;
  input wire [NQ-1:0] pf_drop_mode;
  input wire [NQ-1:0] cs_lossless_mask;
  input wire [NUM_PORTS*CNT_W-1:0] cs_headroom;
  input wire [NQ*CNT_W-1:0] cs_floor;
  input wire [NQ*KP_ALPHA_W-1:0] cs_alpha;
  input wire [CNT_W-1:0] cs_shared_pool;
  output wire ad_admit_s2;
  output wire ad_force_s2;
  output wire [SEL_W-1:0] ad_qid_out_s2;
  output wire [CNT_W-1:0] ad_qdepth_s2;
  output wire [NQ*CNT_W-1:0] ad_pp_occ;
  output wire [NQ-1:0] ad_pp_hdrm_nz;
  output reg ad_enq_valid;
  output reg [KP_QID_W-1:0] ad_enq_qid;
  output reg ad_enq_hdrm;
  output wire [CNT_W-1:0] ad_charged;
  output reg ad_drop_valid;
  output reg [KP_QID_W-1:0] ad_drop_qid;
  output reg [1:0] ad_drop_reason;
  output reg ad_int_lossless;

  // counters, whose vectors are read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [NQ*CNT_W-1:0] ad_floor_used;
  wire [NQ*CNT_W-1:0] ad_shared_used;
  wire [NQ*CNT_W-1:0] ad_occ;
  wire [NQ*CNT_W-1:0] ad_hdrm_used;
  wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used;
  // verilator lint_on UNUSEDSIGNAL
  reg [CNT_W-1:0] ad_shared_total;
  reg [CNT_W-1:0] ad_charged_total;
  wire [NQ*CNT_W-1:0] ad_fu_rel;
  wire [NQ*CNT_W-1:0] ad_su_rel;
  wire [NQ*CNT_W-1:0] ad_hu_rel;
  wire [NQ*CNT_W-1:0] ad_occ_rel;
  wire [NUM_PORTS*CNT_W-1:0] ad_hpu_rel;

  // counters of the stage 2 queue and port, selected a cycle early
  reg [CNT_W-1:0] ad_fu_pre_s2;
  reg [CNT_W-1:0] ad_su_pre_s2;
  reg [CNT_W-1:0] ad_hu_pre_s2;
  reg [CNT_W-1:0] ad_occ_pre_s2;
  reg [CNT_W-1:0] ad_hpu_pre_s2;
  reg [CNT_W-1:0] ad_fu_byp_s2;
  reg [CNT_W-1:0] ad_su_byp_s2;
  reg [CNT_W-1:0] ad_hu_byp_s2;
  reg [CNT_W-1:0] ad_occ_byp_s2;
  reg [CNT_W-1:0] ad_hpu_byp_s2;
  reg [SPLIT_W-1:0] ad_split_pre_s2;
  reg [SPLIT_W-1:0] ad_split_byp_s2;
  reg [K_W-1:0] ad_ksel_s2;
  reg [KEY_W:0] ad_key_pre_s2;
  reg [KEY_W:0] ad_key_byp_s2;
  reg ad_byp_floor_s2;
  reg ad_byp_shared_s2;
  reg ad_byp_hdrm_s2;
  reg ad_byp_occ_s2;
  reg ad_byp_port_s2;

  // Whether a release of k cells reaches past the headroom count, and past
  // the headroom and shared counts together. A release is at most 256
  // cells, so only the low bits of the counts are added.
  localparam LOW_W = K_W;

  function past_headroom;
    input [CNT_W-1:0] hu;
    input [K_W-1:0] k;
    begin
      past_headroom = !(|hu[CNT_W-1:LOW_W]) && (hu[LOW_W-1:0] < k);
    end
  endfunction

  function past_shared;
    input [CNT_W-1:0] su;
    input [CNT_W-1:0] hu;
    input [K_W-1:0] k;
    reg [LOW_W:0] hs_low;
    begin
      hs_low = {1'b0, hu[LOW_W-1:0]} + {1'b0, su[LOW_W-1:0]};
      past_shared = !(|hu[CNT_W-1:LOW_W]) && !(|su[CNT_W-1:LOW_W]) && (hs_low < {1'b0, k});
    end
  endfunction

  // Shared part r of a charge of n cells to a queue whose floor count, after
  // a release of k cells and an added count add_n - sub_r, is used.
  // The released floor count is fu, or fu + hu + su - k when the release
  // reaches the floor. Both candidates are summed in one carry chain each and
  // clamped, and r is picked last, because synthesis shares one adder
  // between two sums that are picked directly.
  function [SPLIT_W-1:0] floor_split;
    input [CNT_W-1:0] fu;
    input [CNT_W-1:0] su;
    input [CNT_W-1:0] hu;
    input [K_W-1:0] k;
    input [N_W-1:0] add_n;
    input [N_W-1:0] sub_r;
    input [CNT_W-1:0] floor;
    input [N_W-1:0] n;
    reg [OVR_W-1:0] fu_w;
    reg [OVR_W-1:0] su_w;
    reg [OVR_W-1:0] hu_w;
    reg [OVR_W-1:0] k_w;
    reg [OVR_W-1:0] add_w;
    reg [OVR_W-1:0] sub_w;
    reg [OVR_W-1:0] floor_w;
    reg [OVR_W-1:0] n_w;
    reg [OVR_W-1:0] over_keep;
    reg [OVR_W-1:0] over_dig;
    reg [OVR_W-1:0] diff_keep;
    reg [OVR_W-1:0] diff_dig;
    reg dig;
    reg [N_W-1:0] r_keep;
    reg [N_W-1:0] r_dig;
    begin
      fu_w = {{(OVR_W - CNT_W) {1'b0}}, fu};
      su_w = {{(OVR_W - CNT_W) {1'b0}}, su};
      hu_w = {{(OVR_W - CNT_W) {1'b0}}, hu};
      k_w = {{(OVR_W - K_W) {1'b0}}, k};
      add_w = {{(OVR_W - N_W) {1'b0}}, add_n};
      sub_w = {{(OVR_W - N_W) {1'b0}}, sub_r};
      floor_w = {{(OVR_W - CNT_W) {1'b0}}, floor};
      n_w = {{(OVR_W - N_W) {1'b0}}, n};
      over_keep = fu_w + add_w + n_w - floor_w - sub_w;
      over_dig = fu_w + hu_w + su_w + add_w + n_w - floor_w - k_w - sub_w;
      diff_keep = fu_w + add_w - floor_w - sub_w;
      diff_dig = fu_w + hu_w + su_w + add_w - floor_w - k_w - sub_w;
      dig = past_shared(su, hu, k);
      r_keep = !diff_keep[OVR_W-1] ? n : over_keep[OVR_W-1] ? {N_W{1'b0}} : over_keep[N_W-1:0];
      r_dig = !diff_dig[OVR_W-1] ? n : over_dig[OVR_W-1] ? {N_W{1'b0}} : over_dig[N_W-1:0];
      floor_split = dig ? r_dig : r_keep;
    end
  endfunction

  // A release of k cells taken from headroom, then shared, then floor.
  // Returns the three released counts and the cells taken from headroom and
  // from the shared pool. Both sums of the counts and k are formed side by
  // side, so only one carry chain precedes the selects.
  localparam REL_W = 3 * CNT_W + 2 * K_W + 2;

  function [REL_W-1:0] release_split;
    input [CNT_W-1:0] fu;
    input [CNT_W-1:0] su;
    input [CNT_W-1:0] hu;
    input [K_W-1:0] k;
    reg [CNT_W-1:0] h_left;
    reg [CNT_W-1:0] hs_left;
    reg h_short;
    reg hs_short;
    reg [K_W-1:0] s_need;
    reg [CNT_W-1:0] fu_rel;
    reg [CNT_W-1:0] su_rel;
    reg [CNT_W-1:0] hu_rel;
    reg [K_W-1:0] take_h;
    reg [K_W-1:0] take_s;
    begin
      h_left = hu - {{(CNT_W - K_W) {1'b0}}, k};
      hs_left = hu + su - {{(CNT_W - K_W) {1'b0}}, k};
      h_short = past_headroom(hu, k);
      hs_short = past_shared(su, hu, k);
      s_need = k - hu[K_W-1:0];
      hu_rel = h_short ? {CNT_W{1'b0}} : h_left;
      su_rel = !h_short ? su : hs_short ? {CNT_W{1'b0}} : hs_left;
      fu_rel = !hs_short ? fu : fu + hu + su - {{(CNT_W - K_W) {1'b0}}, k};
      take_h = h_short ? hu[K_W-1:0] : k;
      take_s = !h_short ? {K_W{1'b0}} : hs_short ? su[K_W-1:0] : s_need;
      release_split = {hs_short, h_short, take_s, take_h, hu_rel, su_rel, fu_rel};
    end
  endfunction

  // The shift is moved from the free count onto the queue's own count, so it
  // stays off the loop through the shared total. For alpha >= 0,
  // su < free << alpha exactly when (su >> alpha) < free, and the 15-bit
  // saturation only fails su == CNT_MAX. For alpha < 0, su < free >> -alpha
  // exactly when ((su + 1) << -alpha) - 1 < free. The top bit flags su full.
  function [KEY_W:0] shared_key;
    input [CNT_W-1:0] used;
    input [KP_ALPHA_W-1:0] alpha;
    reg [KEY_W-1:0] wide;
    reg [KP_ALPHA_W-1:0] alpha_neg;
    begin
      wide = {{(KEY_W - CNT_W) {1'b0}}, used};
      alpha_neg = -alpha;
      shared_key = {
        !alpha[KP_ALPHA_W-1] && (used == CNT_MAX),
        alpha[KP_ALPHA_W-1] ? ((wide + 1'b1) << alpha_neg) - 1'b1 : wide >> alpha[KP_ALPHA_W-2:0]
      };
    end
  endfunction

  // Against free = max(pool - shared_total, 0), key < free is
  // key + total - pool < 0 and r <= free (r > 0) is r + total - pool - 1 < 0.
  // Each is the sign of one carry-save sum, so the loop through the shared
  // total holds a single carry chain.
  function shared_check;
    input [CNT_W-1:0] total;
    input [CNT_W-1:0] pool;
    input [N_W-1:0] r;
    input [KEY_W:0] key;
    reg [SUM_W-1:0] total_wide;
    reg [SUM_W-1:0] pool_inv;
    reg [SUM_W-1:0] key_wide;
    reg [SUM_W-1:0] r_wide;
    reg [SUM_W-1:0] key_sum;
    reg [SUM_W-1:0] r_sum;
    begin
      total_wide = {{(SUM_W - CNT_W) {1'b0}}, total};
      pool_inv = ~{{(SUM_W - CNT_W) {1'b0}}, pool};
      key_wide = {{(SUM_W - KEY_W) {1'b0}}, key[KEY_W-1:0]};
      r_wide = {{(SUM_W - N_W) {1'b0}}, r};
      key_sum = (key_wide ^ total_wide ^ pool_inv) +
          {((key_wide[SUM_W-2:0] & total_wide[SUM_W-2:0]) |
            (key_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0]) |
            (total_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0])), 1'b1};
      r_sum = (r_wide ^ total_wide ^ pool_inv) +
          {((r_wide[SUM_W-2:0] & total_wide[SUM_W-2:0]) |
            (r_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0]) |
            (total_wide[SUM_W-2:0] & pool_inv[SUM_W-2:0])), 1'b0};
      shared_check = (r == {N_W{1'b0}}) || (r_sum[SUM_W-1] && !key[KEY_W] && key_sum[SUM_W-1]);
    end
  endfunction

  // stage 1: queue selection and the terms that do not depend on the counters
  wire [KP_PORT_W-1:0] ad_port_s1 = qc_he_data_s1[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [KP_PRIO_W-1:0] ad_prio_s1 = qc_he_data_s1[KP_HE_PRIO_LSB+:KP_PRIO_W];
  wire [N_W-1:0] ad_n_s1 = qc_he_data_s1[KP_HE_CELLS_LSB+:N_W];
  // the port bits are constant in the one-port build
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_QID_W-1:0] ad_qid_s1 = {ad_port_s1, ad_prio_s1};
  // verilator lint_on UNUSEDSIGNAL
  wire [SEL_W-1:0] ad_sel_s1 = ad_qid_s1[SEL_W-1:0];
  wire [CNT_W-1:0] ad_floor_s1 = cs_floor[ad_sel_s1*CNT_W+:CNT_W];
  reg [CNT_W-1:0] ad_headroom_s1;
  integer ps;

  always @(*) begin
    ad_headroom_s1 = {CNT_W{1'b0}};
    for (ps = 0; ps < NUM_PORTS; ps = ps + 1) begin
      if (ad_port_s1 == ps[KP_PORT_W-1:0]) begin
        ad_headroom_s1 = cs_headroom[ps*CNT_W+:CNT_W];
      end
    end
  end

  reg [WIDE_W-1:0] ad_cap_room_s2;
  reg [CNT_W-1:0] ad_headroom_s2;
  reg ad_lossless_s2;
  wire ad_clk_s2;

  kp_clock_gate u_gate_s2 (
      .clk(clk),
      .gate_en(qc_he_valid_s1),
      .test_en(1'b0),
      .gate_clk(ad_clk_s2)
  );

  always @(posedge ad_clk_s2) begin
    ad_cap_room_s2 <= CAP_LIMIT - {{(WIDE_W - N_W) {1'b0}}, ad_n_s1};
    ad_headroom_s2 <= ad_headroom_s1;
    ad_lossless_s2 <= cs_lossless_mask[ad_sel_s1];
  end

  // stage 2: header fields
  wire [KP_PORT_W-1:0] ad_port_s2 = qc_he_data_s2[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [KP_PRIO_W-1:0] ad_prio_s2 = qc_he_data_s2[KP_HE_PRIO_LSB+:KP_PRIO_W];
  wire ad_roce_s2 = qc_he_data_s2[KP_HE_ROCE];
  wire [N_W-1:0] ad_n_s2 = qc_he_data_s2[KP_HE_CELLS_LSB+:N_W];
  wire [KP_QID_W-1:0] ad_qid_s2 = {ad_port_s2, ad_prio_s2};
  wire [SEL_W-1:0] ad_sel_s2 = ad_qid_s2[SEL_W-1:0];

  // selected queue, with the charge of the operation ahead forwarded
  wire [CNT_W-1:0] ad_fu_s2 = ad_byp_floor_s2 ? ad_fu_byp_s2 : ad_fu_pre_s2;
  wire [CNT_W-1:0] ad_su_s2 = ad_byp_shared_s2 ? ad_su_byp_s2 : ad_su_pre_s2;
  wire [CNT_W-1:0] ad_hu_s2 = ad_byp_hdrm_s2 ? ad_hu_byp_s2 : ad_hu_pre_s2;
  wire [CNT_W-1:0] ad_occ_s2 = ad_byp_occ_s2 ? ad_occ_byp_s2 : ad_occ_pre_s2;
  wire [CNT_W-1:0] ad_hpu_s2 = ad_byp_port_s2 ? ad_hpu_byp_s2 : ad_hpu_pre_s2;

  // a charge of the same queue ahead, to shared or to headroom
  wire ad_byp_any_s2 = ad_byp_shared_s2 || ad_byp_hdrm_s2;

  wire ad_xoff_s2 = pf_xoff[ad_sel_s2];
  wire ad_dropmode_s2 = pf_drop_mode[ad_sel_s2];

  assign ad_qdepth_s2 = ad_occ_s2;

  // releases are registered on entry, decoded per queue, and applied in the
  // next cycle
  reg [NQ*K_W-1:0] ad_rel_count_q;
  reg [NQ-1:0] ad_rel_hit1_q;
  reg [NQ-1:0] ad_rel_hit0_q;
  reg [K_W-1:0] ad_rel_total_q;
  integer rq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_rel_count_q <= {(NQ * K_W) {1'b0}};
      ad_rel_hit1_q  <= {NQ{1'b0}};
      ad_rel_hit0_q  <= {NQ{1'b0}};
      ad_rel_total_q <= {K_W{1'b0}};
    end else begin
      for (rq = 0; rq < NQ; rq = rq + 1) begin
        ad_rel_hit1_q[rq] <= lk_rel1_valid && (lk_rel1_qid == rq[KP_QID_W-1:0]);
        ad_rel_hit0_q[rq] <= lk_rel0_valid && (lk_rel0_qid == rq[KP_QID_W-1:0]) &&
            !(lk_rel1_valid && (lk_rel1_qid == rq[KP_QID_W-1:0]));
        ad_rel_count_q[rq*K_W+:K_W] <=
            ((lk_rel1_valid && (lk_rel1_qid == rq[KP_QID_W-1:0])) ? {1'b0, lk_rel1_cells} : {K_W{1'b0}}) +
            {{(K_W - 1) {1'b0}}, lk_rel0_valid && (lk_rel0_qid == rq[KP_QID_W-1:0])};
      end
      ad_rel_total_q <= (lk_rel1_valid ? {1'b0, lk_rel1_cells} : {K_W{1'b0}}) +
          {{(K_W - 1) {1'b0}}, lk_rel0_valid};
    end
  end

  // release of the selected queue in this cycle, split from its own counters
  // the takes of the selected queue are summed from the queue itself, and
  // its released floor count is read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [REL_W-1:0] ad_rel_sel_s2 = release_split(ad_fu_s2, ad_su_s2, ad_hu_s2, ad_ksel_s2);
  wire [CNT_W-1:0] ad_fu_rel_sel = ad_rel_sel_s2[0+:CNT_W];
  // verilator lint_on UNUSEDSIGNAL
  wire [CNT_W-1:0] ad_su_rel_sel = ad_rel_sel_s2[CNT_W+:CNT_W];
  wire [CNT_W-1:0] ad_hu_rel_sel = ad_rel_sel_s2[2*CNT_W+:CNT_W];
  wire ad_h_short_sel = ad_rel_sel_s2[REL_W-2];
  wire ad_hs_short_sel = ad_rel_sel_s2[REL_W-1];
  wire [CNT_W-1:0] ad_ksel_w = {{(CNT_W - K_W) {1'b0}}, ad_ksel_s2};

  // cap, against the room left for this charge
  wire [WIDE_W-1:0] ad_cap_sum_s2 = {2'b00, ad_charged_total} + {2'b00, lk_held_cells};
  wire ad_cap_fail_s2 = (ad_cap_sum_s2 > ad_cap_room_s2);

  // floor part: r = n when the floor is full, else max(fu + n - floor, 0),
  // formed in stage 1 from both candidates of the floor count
  wire [SPLIT_W-1:0] ad_split_s2 = ad_byp_floor_s2 ? ad_split_byp_s2 : ad_split_pre_s2;
  wire [N_W-1:0] ad_r_s2 = ad_split_s2;
  wire [N_W-1:0] ad_r_pre_s2 = ad_split_pre_s2;
  wire [N_W-1:0] ad_r_byp_s2 = ad_split_byp_s2;
  wire ad_r_zero_s2 = (ad_r_s2 == {N_W{1'b0}});

  // shared pool with the dynamic threshold
  // The check is made for both candidates and the forward select comes
  // last, so the select and its fan-out stay off the carry chain of the loop
  // through the shared total.
  wire ad_shared_ok_pre_s2 = shared_check(ad_shared_total, cs_shared_pool, ad_r_pre_s2, ad_key_pre_s2);
  wire ad_shared_ok_byp_s2 = shared_check(ad_shared_total, cs_shared_pool, ad_r_byp_s2, ad_key_byp_s2);
  wire ad_shared_ok_s2 = ad_byp_any_s2 ? ad_shared_ok_byp_s2 : ad_shared_ok_pre_s2;

  // headroom, against the room left in the port, for the same candidates
  wire [CNT_W:0] ad_room_pre_s2 = {1'b0, ad_headroom_s2} - {1'b0, ad_hpu_pre_s2};
  wire [CNT_W:0] ad_room_byp_s2 = {1'b0, ad_headroom_s2} - {1'b0, ad_hpu_byp_s2};
  wire ad_hdrm_pre_s2 = !ad_room_pre_s2[CNT_W] &&
      ({{(CNT_W - N_W) {1'b0}}, ad_r_pre_s2} <= ad_room_pre_s2[CNT_W-1:0]);
  wire ad_hdrm_port_s2 = !ad_room_byp_s2[CNT_W] &&
      ({{(CNT_W - N_W) {1'b0}}, ad_r_pre_s2} <= ad_room_byp_s2[CNT_W-1:0]);
  wire ad_hdrm_byp_s2 = !ad_room_byp_s2[CNT_W] &&
      ({{(CNT_W - N_W) {1'b0}}, ad_r_byp_s2} <= ad_room_byp_s2[CNT_W-1:0]);
  wire ad_hdrm_ok_s2 = ad_byp_any_s2 ? ad_hdrm_byp_s2 : ad_byp_port_s2 ? ad_hdrm_port_s2 : ad_hdrm_pre_s2;

  wire ad_qp_over_s2 = qc_qp_over_s2;

  // decision
  reg ad_admit;
  reg ad_to_hdrm;
  reg ad_counted_drop;
  reg [1:0] ad_reason;
  reg ad_lossless_drop;

  always @(*) begin
    ad_admit = 1'b0;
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
    end else if (ad_qp_over_s2 && !ad_lossless_s2) begin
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

  wire ad_charge_s2 = qc_he_valid_s2 && ad_admit;

  assign ad_admit_s2   = ad_charge_s2;
  assign ad_force_s2   = ad_charge_s2 && ad_qp_over_s2;
  assign ad_qid_out_s2 = ad_sel_s2;

  // charge and release per queue, summed in one update
  // the released value and the charged value are both formed ahead of the
  // decision, which then only selects between them
  wire ad_charge_shared = ad_charge_s2 && !ad_to_hdrm;
  wire ad_charge_hdrm = ad_charge_s2 && ad_to_hdrm;

  // The shared total takes its own copy of the shared charge, to keep the
  // fan-out of the decision off its loop.
  wire ad_st_early_ok = qc_he_valid_s2 && !(ad_roce_s2 && !qc_known_s2) && !ad_dropmode_s2 &&
      !ad_cap_fail_s2 && !(ad_qp_over_s2 && !ad_lossless_s2) && !(ad_lossless_s2 && ad_xoff_s2);
  wire ad_st_shared_ok = ad_byp_any_s2 ? ad_shared_ok_byp_s2 : ad_shared_ok_pre_s2;
  wire ad_st_charge = ad_st_early_ok && ad_st_shared_ok;

  wire [K_W-1:0] ad_rel_h1[0:NQ-1];
  wire [K_W-1:0] ad_rel_s1[0:NQ-1];
  wire ad_rel_h0[0:NQ-1];
  wire ad_rel_s0[0:NQ-1];

  // charged values of the selected queue, each candidate in one sum and
  // picked by how far the release reaches
  wire [CNT_W-1:0] ad_n_w = {{(CNT_W - N_W) {1'b0}}, ad_n_s2};
  wire [CNT_W-1:0] ad_r_w = {{(CNT_W - N_W) {1'b0}}, ad_r_s2};
  wire [CNT_W-1:0] ad_fu_chg = ad_hs_short_sel ?
      ad_fu_s2 + ad_hu_s2 + ad_su_s2 + ad_n_w - ad_r_w - ad_ksel_w : ad_fu_s2 + ad_n_w - ad_r_w;
  wire [CNT_W-1:0] ad_su_chg = !ad_h_short_sel ? ad_su_s2 + ad_r_w :
      ad_hs_short_sel ? ad_r_w : ad_hu_s2 + ad_su_s2 + ad_r_w - ad_ksel_w;
  wire [CNT_W-1:0] ad_hu_chg = ad_h_short_sel ? ad_r_w : ad_hu_s2 + ad_r_w - ad_ksel_w;
  wire [CNT_W-1:0] ad_occ_chg = ad_occ_s2 + {{(CNT_W - N_W) {1'b0}}, ad_n_s2} - ad_ksel_w;

  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_queue
      wire hit0 = ad_rel_hit0_q[q];
      wire hit1 = ad_rel_hit1_q[q];
      wire [K_W-1:0] count = ad_rel_count_q[q*K_W+:K_W];
      wire mine = (ad_qid_s2 == q);
      reg [CNT_W-1:0] fu;
      reg [CNT_W-1:0] su;
      reg [CNT_W-1:0] hu;
      reg [CNT_W-1:0] occ;
      wire hu_nz = |hu;

      // verilator lint_off UNUSEDSIGNAL
      wire [REL_W-1:0] split = release_split(fu, su, hu, count);
      // verilator lint_on UNUSEDSIGNAL
      wire [CNT_W-1:0] fu_rel = split[0+:CNT_W];
      wire [CNT_W-1:0] su_rel = split[CNT_W+:CNT_W];
      wire [CNT_W-1:0] hu_rel = split[2*CNT_W+:CNT_W];
      wire [K_W-1:0] take_h = split[3*CNT_W+:K_W];
      wire [K_W-1:0] take_s = split[3*CNT_W+K_W+:K_W];
      wire [CNT_W-1:0] occ_rel = occ - {{(CNT_W - K_W) {1'b0}}, count};
      wire touch = (count != {K_W{1'b0}}) || (mine && ad_charge_s2);
      wire gclk;

      // the counted release and a lone single release are summed apart
      assign ad_rel_h1[q] = hit1 ? take_h : {K_W{1'b0}};
      assign ad_rel_s1[q] = hit1 ? take_s : {K_W{1'b0}};
      assign ad_rel_h0[q] = hit0 && take_h[0];
      assign ad_rel_s0[q] = hit0 && take_s[0];
      assign ad_fu_rel[q*CNT_W+:CNT_W] = fu_rel;
      assign ad_su_rel[q*CNT_W+:CNT_W] = su_rel;
      assign ad_hu_rel[q*CNT_W+:CNT_W] = hu_rel;
      assign ad_occ_rel[q*CNT_W+:CNT_W] = occ_rel;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(touch),
          .test_en(1'b0),
          .gate_clk(gclk)
      );

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) begin
          fu  <= {CNT_W{1'b0}};
          su  <= {CNT_W{1'b0}};
          hu  <= {CNT_W{1'b0}};
          occ <= {CNT_W{1'b0}};
        end else begin
          fu  <= (mine && ad_charge_s2) ? ad_fu_chg : fu_rel;
          su  <= (mine && ad_charge_shared) ? ad_su_chg : su_rel;
          hu  <= (mine && ad_charge_hdrm) ? ad_hu_chg : hu_rel;
          occ <= (mine && ad_charge_s2) ? ad_occ_chg : occ_rel;
        end
      end

      assign ad_floor_used[q*CNT_W+:CNT_W] = fu;
      assign ad_shared_used[q*CNT_W+:CNT_W] = su;
      assign ad_hdrm_used[q*CNT_W+:CNT_W] = hu;
      assign ad_occ[q*CNT_W+:CNT_W] = occ;
      assign ad_pp_occ[q*CNT_W+:CNT_W] = occ;
      assign ad_pp_hdrm_nz[q] = hu_nz;
    end
  endgenerate

  // port and global sums of released cells
  // only the queues of the two releases take cells, so each sum is an OR
  reg [K_W-1:0] ad_rel_hdrm1_port[0:NUM_PORTS-1];
  reg ad_rel_hdrm0_port[0:NUM_PORTS-1];
  reg [K_W-1:0] ad_rel_shared1;
  reg ad_rel_shared0;
  integer i;
  integer p;

  always @(*) begin
    ad_rel_shared1 = {K_W{1'b0}};
    ad_rel_shared0 = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      ad_rel_hdrm1_port[p] = {K_W{1'b0}};
      ad_rel_hdrm0_port[p] = 1'b0;
    end
    for (i = 0; i < NQ; i = i + 1) begin
      ad_rel_shared1 = ad_rel_shared1 | ad_rel_s1[i];
      ad_rel_shared0 = ad_rel_shared0 | ad_rel_s0[i];
      ad_rel_hdrm1_port[i/KP_PRIOS] = ad_rel_hdrm1_port[i/KP_PRIOS] | ad_rel_h1[i];
      ad_rel_hdrm0_port[i/KP_PRIOS] = ad_rel_hdrm0_port[i/KP_PRIOS] | ad_rel_h0[i];
    end
  end

  genvar pt;
  generate
    for (pt = 0; pt < NUM_PORTS; pt = pt + 1) begin : g_port
      wire mine = (ad_port_s2 == pt);
      reg [CNT_W-1:0] hpu;
      wire [CNT_W-1:0] hpu_rel = hpu - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_port[pt]} -
          {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_port[pt]};
      wire [CNT_W-1:0] hpu_chg = hpu + ad_r_w - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_port[pt]} -
          {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_port[pt]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hpu <= {CNT_W{1'b0}};
        end else begin
          hpu <= (mine && ad_charge_hdrm) ? hpu_chg : hpu_rel;
        end
      end

      assign ad_hdrm_port_used[pt*CNT_W+:CNT_W] = hpu;
      assign ad_hpu_rel[pt*CNT_W+:CNT_W] = hpu_rel;
    end
  endgenerate

  wire [CNT_W-1:0] ad_st_less1 = {{(CNT_W - K_W) {1'b0}}, ad_rel_shared1};
  wire [CNT_W-1:0] ad_st_less0 = {{(CNT_W - 1) {1'b0}}, ad_rel_shared0};
  wire [CNT_W-1:0] ad_st_rel = ad_shared_total - ad_st_less1 - ad_st_less0;
  wire [CNT_W-1:0] ad_st_chg_pre = ad_shared_total + {{(CNT_W - N_W) {1'b0}}, ad_r_pre_s2} -
      ad_st_less1 - ad_st_less0;
  wire [CNT_W-1:0] ad_st_chg_byp = ad_shared_total + {{(CNT_W - N_W) {1'b0}}, ad_r_byp_s2} -
      ad_st_less1 - ad_st_less0;
  wire [CNT_W-1:0] ad_st_chg = ad_byp_any_s2 ? ad_st_chg_byp : ad_st_chg_pre;
  wire [CNT_W-1:0] ad_ct_rel = ad_charged_total - {{(CNT_W - K_W) {1'b0}}, ad_rel_total_q};
  wire [CNT_W-1:0] ad_ct_chg = ad_charged_total + {{(CNT_W - N_W) {1'b0}}, ad_n_s2} -
      {{(CNT_W - K_W) {1'b0}}, ad_rel_total_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_shared_total  <= {CNT_W{1'b0}};
      ad_charged_total <= {CNT_W{1'b0}};
    end else begin
      ad_shared_total  <= ad_st_charge ? ad_st_chg : ad_st_rel;
      ad_charged_total <= ad_charge_s2 ? ad_ct_chg : ad_ct_rel;
    end
  end

  assign ad_charged = ad_charged_total;

  // stage 1 selects its counters after this cycle's releases; when the
  // stage 2 operation charges the same queue or port, its charged values
  // are kept beside them and chosen in stage 2
  reg [CNT_W-1:0] ad_hpu_pre_s1;
  reg [K_W-1:0] ad_rel_hdrm1_sel;
  reg ad_rel_hdrm0_sel;

  always @(*) begin
    ad_hpu_pre_s1 = {CNT_W{1'b0}};
    ad_rel_hdrm1_sel = {K_W{1'b0}};
    ad_rel_hdrm0_sel = 1'b0;
    for (ps = 0; ps < NUM_PORTS; ps = ps + 1) begin
      if (ad_port_s1 == ps[KP_PORT_W-1:0]) begin
        ad_hpu_pre_s1 = ad_hpu_rel[ps*CNT_W+:CNT_W];
      end
      if (ad_port_s2 == ps[KP_PORT_W-1:0]) begin
        ad_rel_hdrm1_sel = ad_rel_hdrm1_port[ps];
        ad_rel_hdrm0_sel = ad_rel_hdrm0_port[ps];
      end
    end
  end

  wire [CNT_W-1:0] ad_hpu_rel_sel = ad_hpu_s2 - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_sel} -
      {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_sel};
  wire [CNT_W-1:0] ad_hpu_chg_sel = ad_hpu_s2 + ad_r_w - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_sel} -
      {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_sel};

  // the floor split of the stage 1 queue, from its counters and this cycle's
  // release, or from the stage 2 queue's when that charges the same queue
  wire [SPLIT_W-1:0] ad_split_pre_s1 = floor_split(
      ad_floor_used[ad_sel_s1*CNT_W+:CNT_W],
      ad_shared_used[ad_sel_s1*CNT_W+:CNT_W],
      ad_hdrm_used[ad_sel_s1*CNT_W+:CNT_W],
      ad_rel_count_q[ad_sel_s1*K_W+:K_W],
      {N_W{1'b0}},
      {N_W{1'b0}},
      ad_floor_s1,
      ad_n_s1
  );
  // Both sources of the stage 2 counters are split and the forward select
  // comes last, so its fan-out stays off this carry chain. The select is an
  // AND-OR rather than a multiplexer because synthesis shares the two adders
  // behind a multiplexer and puts the select back in front of them.
  wire [SPLIT_W-1:0] ad_split_fwd_pre_s1 = floor_split(
      ad_fu_pre_s2, ad_su_pre_s2, ad_hu_pre_s2, ad_ksel_s2, ad_n_s2, ad_r_pre_s2, ad_floor_s1, ad_n_s1
  );
  wire [SPLIT_W-1:0] ad_split_fwd_byp_s1 = floor_split(
      ad_fu_byp_s2, ad_su_byp_s2, ad_hu_byp_s2, ad_ksel_s2, ad_n_s2, ad_r_byp_s2, ad_floor_s1, ad_n_s1
  );
  wire [SPLIT_W-1:0] ad_split_byp_s1 = ({SPLIT_W{ad_byp_any_s2}} & ad_split_fwd_byp_s1) |
      ({SPLIT_W{!ad_byp_any_s2}} & ad_split_fwd_pre_s1);

  wire [KP_ALPHA_W-1:0] ad_alpha_s1 = cs_alpha[ad_sel_s1*KP_ALPHA_W+:KP_ALPHA_W];
  wire [KEY_W:0] ad_key_pre_s1 = shared_key(ad_su_rel[ad_sel_s1*CNT_W+:CNT_W], ad_alpha_s1);
  wire [KEY_W:0] ad_key_chg_s1 = shared_key(ad_su_chg, ad_alpha_s1);
  wire [KEY_W:0] ad_key_rel_s1 = shared_key(ad_su_rel_sel, ad_alpha_s1);

  // releases arriving now are applied in the cycle this operation is in stage 2
  wire ad_next_hit0_s1 = lk_rel0_valid && (lk_rel0_qid == ad_qid_s1);
  wire ad_next_hit1_s1 = lk_rel1_valid && (lk_rel1_qid == ad_qid_s1);
  wire [K_W-1:0] ad_ksel_s1 = (ad_next_hit1_s1 ? {1'b0, lk_rel1_cells} : {K_W{1'b0}}) +
      {{(K_W - 1) {1'b0}}, ad_next_hit0_s1};

  always @(posedge ad_clk_s2) begin
    ad_ksel_s2 <= ad_ksel_s1;
    ad_key_pre_s2 <= ad_key_pre_s1;
    ad_key_byp_s2 <= ad_charge_shared ? ad_key_chg_s1 : ad_key_rel_s1;
    ad_split_pre_s2 <= ad_split_pre_s1;
    ad_split_byp_s2 <= ad_split_byp_s1;
    ad_fu_pre_s2 <= ad_fu_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_su_pre_s2 <= ad_su_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_hu_pre_s2 <= ad_hu_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_occ_pre_s2 <= ad_occ_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_hpu_pre_s2 <= ad_hpu_pre_s1;
    ad_fu_byp_s2 <= ad_fu_chg;
    ad_su_byp_s2 <= ad_charge_shared ? ad_su_chg : ad_su_rel_sel;
    ad_hu_byp_s2 <= ad_charge_hdrm ? ad_hu_chg : ad_hu_rel_sel;
    ad_occ_byp_s2 <= ad_occ_chg;
    ad_hpu_byp_s2 <= ad_charge_hdrm ? ad_hpu_chg_sel : ad_hpu_rel_sel;
  end

  // Each counter has its own forward select, set only when the charge
  // changes that counter. A counter the charge leaves alone has its stage 1
  // value right, and the selects differ, so synthesis keeps them apart and
  // each has a small fan-out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_byp_floor_s2  <= 1'b0;
      ad_byp_shared_s2 <= 1'b0;
      ad_byp_hdrm_s2   <= 1'b0;
      ad_byp_occ_s2    <= 1'b0;
      ad_byp_port_s2   <= 1'b0;
    end else begin
      ad_byp_floor_s2  <= ad_charge_s2 && (ad_sel_s2 == ad_sel_s1) && (ad_r_s2 != ad_n_s2);
      ad_byp_shared_s2 <= ad_charge_shared && (ad_sel_s2 == ad_sel_s1);
      ad_byp_hdrm_s2   <= ad_charge_hdrm && (ad_sel_s2 == ad_sel_s1);
      ad_byp_occ_s2    <= ad_charge_s2 && (ad_sel_s2 == ad_sel_s1);
      ad_byp_port_s2   <= ad_charge_hdrm && (ad_port_s2 == ad_port_s1);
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
      ad_enq_valid <= ad_charge_s2;
      ad_enq_qid <= ad_qid_s2;
      ad_enq_hdrm <= ad_to_hdrm && !ad_r_zero_s2;
      ad_drop_valid <= qc_he_valid_s2 && ad_counted_drop;
      ad_drop_qid <= ad_qid_s2;
      ad_drop_reason <= ad_reason;
      ad_int_lossless <= qc_he_valid_s2 && ad_lossless_drop;
    end
  end

endmodule
