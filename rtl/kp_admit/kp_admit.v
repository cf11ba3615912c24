module kp_admit (
    clk,
    rst_n,
    scan_en,
    qc_he_valid_s1,
    qc_he_data_s1,
    qc_he_valid_s2,
    qc_he_data_s2,
    qc_known_s2,
    qc_qp_over_s2,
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
    cs_shared_pool,
    ad_admit_s2,
    ad_force_s2,
    ad_carve_s2,
    ad_qid_out_s2,
    ad_qdepth_pre_s2,
    ad_qdepth_byp_s2,
    ad_qdepth_fwd_s2,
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
    ad_drop_valid,
    ad_drop_qid,
    ad_drop_reason,
    ad_int_lossless
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  `include "kp_admit_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam SPLIT_W = CELLS_W;
  localparam [WIDE_W-1:0] CAP_LIMIT = KP_NUM_CELLS - KP_PREADMIT_MARGIN;
  localparam PORT_LAST = NUM_PORTS - 1;
  localparam [KP_PORT_W-1:0] PORT_MASK = PORT_LAST[KP_PORT_W-1:0];
  localparam SEL_W = $clog2(NQ);

  input wire clk;
  input wire rst_n;
  input wire scan_en;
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
  input wire lk_rel0_carve;
  input wire lk_rel1_valid;
  input wire [KP_QID_W-1:0] lk_rel1_qid;
  input wire [CELLS_W-1:0] lk_rel1_cells;
  input wire lk_rel1_carve;
  input wire [CNT_W-1:0] lk_held_cells;
  input wire [NQ-1:0] pf_xoff;
  input wire [NQ-1:0] pf_drop_mode;
  input wire [NQ-1:0] cs_lossless_mask;
  input wire [NUM_PORTS*CNT_W-1:0] cs_headroom;
  input wire [NUM_PORTS*CNT_W-1:0] cs_carve;
  input wire [NQ*CNT_W-1:0] cs_floor;
  input wire [NQ*CNT_W-1:0] cs_floor_next;
  input wire [NQ*KP_ALPHA_W-1:0] cs_alpha;
  input wire [CNT_W-1:0] cs_shared_pool;
  output wire ad_admit_s2;
  output wire ad_force_s2;
  output wire ad_carve_s2;
  output wire [SEL_W-1:0] ad_qid_out_s2;
  output wire [CNT_W-1:0] ad_qdepth_pre_s2;
  output wire [CNT_W-1:0] ad_qdepth_byp_s2;
  output wire ad_qdepth_fwd_s2;
  output wire [NQ*CNT_W-1:0] ad_pp_occ;
  output wire [NQ*CNT_W-1:0] ad_pp_occ_all;
  output wire [NQ-1:0] ad_pp_hdrm_nz;
  output reg [NQ-1:0] ad_pp_pending;
  output wire ad_enq_valid;
  output wire [KP_QID_W-1:0] ad_enq_qid;
  output wire ad_enq_hdrm;
  output wire [CNT_W-1:0] ad_charged;
  output wire [CNT_W-1:0] ad_shared_total;
  output wire [NUM_PORTS*CNT_W-1:0] ad_carve_port_used;
  output reg [NUM_PORTS*KP_AD_CARVE_EV_W-1:0] ad_carve_ev;
  output wire ad_drop_valid;
  output wire [KP_QID_W-1:0] ad_drop_qid;
  output wire [1:0] ad_drop_reason;
  output wire ad_int_lossless;

  // verilator lint_off UNUSEDSIGNAL
  `include "kp_admit_func.vh"
  // verilator lint_on UNUSEDSIGNAL

  // counters, whose vectors are read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [NQ*CNT_W-1:0] ad_floor_used;
  wire [NQ*CNT_W-1:0] ad_hdrm_used;
  wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used;
  wire [NQ*CNT_W-1:0] ad_floor_used_rel;
  wire [NQ*CNT_W-1:0] ad_hdrm_used_rel;
  // verilator lint_on UNUSEDSIGNAL
  wire [NQ*CNT_W-1:0] ad_shared_used;
  wire [NQ*CNT_W-1:0] ad_occ;
  wire [CNT_W-1:0] ad_charged_total;
  wire [NQ*CNT_W-1:0] ad_shared_used_rel;
  wire [NQ*CNT_W-1:0] ad_occ_rel;
  wire [NQ*CNT_W-1:0] ad_occ_all;
  wire [NQ*CNT_W-1:0] ad_occ_all_rel;
  wire [NUM_PORTS*CNT_W-1:0] ad_carve_port_used_rel;
  wire [NQ*CNT_W-1:0] ad_shared_left;
  wire [NQ-1:0] ad_hdrm_short;
  wire [NQ-1:0] ad_shared_short;
  wire [NQ*OVR_W-1:0] ad_floor_diff;
  wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used_rel;
  wire [NUM_PORTS*COUNT_W-1:0] ad_rel_hdrm1_port;
  wire [NUM_PORTS-1:0] ad_rel_hdrm0_port;
  wire [COUNT_W-1:0] ad_rel_shared1;
  wire ad_rel_shared0;
  wire ad_charge_s2;
  wire ad_charge_pool;
  wire ad_charge_shared;
  wire ad_charge_hdrm;
  wire ad_charge_carve;
  wire ad_carve_miss_s2;

  // counters of the stage 2 queue and port, selected a cycle early
  reg [CNT_W-1:0] ad_floor_used_pre_s2;
  reg [CNT_W-1:0] ad_shared_used_pre_s2;
  reg [CNT_W-1:0] ad_hdrm_used_pre_s2;
  reg [CNT_W-1:0] ad_occ_pre_s2;
  reg [CNT_W-1:0] ad_hdrm_port_used_pre_s2;
  reg [CNT_W-1:0] ad_floor_used_byp_s2;
  reg [CNT_W-1:0] ad_shared_used_byp_s2;
  reg [CNT_W-1:0] ad_hdrm_used_byp_s2;
  reg [CNT_W-1:0] ad_occ_byp_s2;
  reg [CNT_W-1:0] ad_hdrm_port_used_byp_s2;
  reg [CNT_W-1:0] ad_occ_all_pre_s2;
  reg [CNT_W-1:0] ad_occ_all_byp_s2;
  reg [CNT_W-1:0] ad_carve_port_used_pre_s2;
  reg [CNT_W-1:0] ad_carve_port_used_byp_s2;
  reg [CNT_W:0] ad_carve_room_pre_s2;
  reg [CNT_W:0] ad_carve_room_byp_s2;
  reg [SPLIT_W-1:0] ad_split_pre_s2;
  reg [SPLIT_W-1:0] ad_split_byp_s2;
  reg [COUNT_W-1:0] ad_count_sel_s2;
  reg [COUNT_W-1:0] ad_count_all_sel_s2;
  reg [KEY_W:0] ad_key_pre_s2;
  reg [KEY_W:0] ad_key_byp_s2;
  reg ad_byp_floor_s2;
  reg ad_byp_shared_s2;
  reg ad_byp_hdrm_s2;
  reg ad_byp_occ_s2;
  reg ad_byp_port_s2;
  reg ad_byp_all_s2;
  reg ad_byp_carve_s2;

  // stage 1: queue selection and the terms that do not depend on the counters
  wire [KP_PORT_W-1:0] ad_port_s1 = qc_he_data_s1[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [KP_PRIO_W-1:0] ad_prio_s1 = qc_he_data_s1[KP_HE_PRIO_LSB+:KP_PRIO_W];
  wire [CELLS_W-1:0] ad_cells_s1 = qc_he_data_s1[KP_HE_CELLS_LSB+:CELLS_W];
  // the port bits are constant in the one-port build
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_QID_W-1:0] ad_qid_s1 = {ad_port_s1, ad_prio_s1};
  // verilator lint_on UNUSEDSIGNAL
  wire [SEL_W-1:0] ad_sel_s1 = ad_qid_s1[SEL_W-1:0];
  // The floor kept with this operation forms the split of the one behind it,
  // so it is taken from the set that operation will read.
  wire [CNT_W-1:0] ad_floor_s1 = cs_floor_next[ad_sel_s1*CNT_W+:CNT_W];
  reg [CNT_W-1:0] ad_headroom_s1;
  reg [CNT_W-1:0] ad_carve_size_s1;
  integer ps;

  always @(*) begin
    ad_headroom_s1 = {CNT_W{1'b0}};
    ad_carve_size_s1 = {CNT_W{1'b0}};
    for (ps = 0; ps < NUM_PORTS; ps = ps + 1) begin
      if (ad_port_s1 == ps[KP_PORT_W-1:0]) begin
        ad_headroom_s1 = cs_headroom[ps*CNT_W+:CNT_W];
        ad_carve_size_s1 = cs_carve[ps*CNT_W+:CNT_W];
      end
    end
  end

  reg [WIDE_W-1:0] ad_cap_room_s2;
  reg [CNT_W-1:0] ad_headroom_s2;
  reg [CNT_W-1:0] ad_carve_size_s2;
  reg [CNT_W-1:0] ad_floor_s2;
  reg ad_lossless_s2;
  wire ad_clk_s2;

  kp_clock_gate u_gate_s2 (
      .clk(clk),
      .gate_en(qc_he_valid_s1),
      .test_en(scan_en),
      .gate_clk(ad_clk_s2)
  );

  always @(posedge ad_clk_s2) begin
    ad_cap_room_s2 <= CAP_LIMIT - {{(WIDE_W - CELLS_W) {1'b0}}, ad_cells_s1};
    ad_headroom_s2 <= ad_headroom_s1;
    ad_carve_size_s2 <= ad_carve_size_s1;
    ad_floor_s2 <= ad_floor_s1;
    ad_lossless_s2 <= cs_lossless_mask[ad_sel_s1];
  end

  // stage 2: header fields
  wire [KP_PORT_W-1:0] ad_port_s2 = qc_he_data_s2[KP_HE_PORT_LSB+:KP_PORT_W] & PORT_MASK;
  wire [KP_PRIO_W-1:0] ad_prio_s2 = qc_he_data_s2[KP_HE_PRIO_LSB+:KP_PRIO_W];
  wire ad_roce_s2 = qc_he_data_s2[KP_HE_ROCE];
  wire ad_readrsp_s2 = qc_he_data_s2[KP_HE_READRSP];
  wire [CELLS_W-1:0] ad_cells_s2 = qc_he_data_s2[KP_HE_CELLS_LSB+:CELLS_W];
  wire [KP_QID_W-1:0] ad_qid_s2 = {ad_port_s2, ad_prio_s2};
  wire [SEL_W-1:0] ad_sel_s2 = ad_qid_s2[SEL_W-1:0];

  // selected queue, with the charge of the operation ahead forwarded
  wire [CNT_W-1:0] ad_floor_used_s2 = ad_byp_floor_s2 ? ad_floor_used_byp_s2 : ad_floor_used_pre_s2;
  wire [CNT_W-1:0] ad_shared_used_s2 = ad_byp_shared_s2 ? ad_shared_used_byp_s2 : ad_shared_used_pre_s2;
  wire [CNT_W-1:0] ad_hdrm_used_s2 = ad_byp_hdrm_s2 ? ad_hdrm_used_byp_s2 : ad_hdrm_used_pre_s2;
  wire [CNT_W-1:0] ad_occ_s2 = ad_byp_occ_s2 ? ad_occ_byp_s2 : ad_occ_pre_s2;
  wire [CNT_W-1:0] ad_occ_all_s2 = ad_byp_all_s2 ? ad_occ_all_byp_s2 : ad_occ_all_pre_s2;
  wire [CNT_W-1:0] ad_carve_port_used_s2 = ad_byp_carve_s2 ? ad_carve_port_used_byp_s2 :
      ad_carve_port_used_pre_s2;
  wire [CNT_W-1:0] ad_hdrm_port_used_s2 = ad_byp_port_s2 ? ad_hdrm_port_used_byp_s2 :
      ad_hdrm_port_used_pre_s2;

  // a charge of the same queue ahead, to shared or to headroom
  wire ad_byp_any_s2 = ad_byp_shared_s2 || ad_byp_hdrm_s2;

  wire ad_xoff_s2 = pf_xoff[ad_sel_s2];
  wire ad_dropmode_s2 = pf_drop_mode[ad_sel_s2];

  // the queue depth leaves unselected, so that the ECN terms are formed for both
  assign ad_qdepth_pre_s2 = ad_occ_all_pre_s2;
  assign ad_qdepth_byp_s2 = ad_occ_all_byp_s2;
  assign ad_qdepth_fwd_s2 = ad_byp_all_s2;

  // releases are registered on entry, decoded per queue, and applied in the
  // next cycle; a carved release goes to the carve counters only
  wire ad_rel0_pool = lk_rel0_valid && !lk_rel0_carve;
  wire ad_rel1_pool = lk_rel1_valid && !lk_rel1_carve;
  wire ad_rel0_carve = lk_rel0_valid && lk_rel0_carve;
  wire ad_rel1_carve = lk_rel1_valid && lk_rel1_carve;
  reg [NQ*COUNT_W-1:0] ad_rel_count_q;
  reg [NQ-1:0] ad_rel_hit1_q;
  reg [NQ-1:0] ad_rel_hit0_q;
  reg [COUNT_W-1:0] ad_rel_total_q;
  integer rq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_rel_count_q <= {(NQ * COUNT_W) {1'b0}};
      ad_rel_hit1_q  <= {NQ{1'b0}};
      ad_rel_hit0_q  <= {NQ{1'b0}};
      ad_rel_total_q <= {COUNT_W{1'b0}};
    end else begin
      for (rq = 0; rq < NQ; rq = rq + 1) begin
        ad_rel_hit1_q[rq] <= ad_rel1_pool && (lk_rel1_qid == rq[KP_QID_W-1:0]);
        ad_rel_hit0_q[rq] <= ad_rel0_pool && (lk_rel0_qid == rq[KP_QID_W-1:0]) &&
            !(ad_rel1_pool && (lk_rel1_qid == rq[KP_QID_W-1:0]));
        ad_rel_count_q[rq*COUNT_W+:COUNT_W] <=
            ((ad_rel1_pool && (lk_rel1_qid == rq[KP_QID_W-1:0])) ? {1'b0, lk_rel1_cells} : {COUNT_W{1'b0}}) +
            {{(COUNT_W - 1) {1'b0}}, ad_rel0_pool && (lk_rel0_qid == rq[KP_QID_W-1:0])};
      end
      ad_rel_total_q <= (lk_rel1_valid ? {1'b0, lk_rel1_cells} : {COUNT_W{1'b0}}) +
          {{(COUNT_W - 1) {1'b0}}, lk_rel0_valid};
    end
  end

  // carved releases by queue and by port
  reg [NQ*COUNT_W-1:0] ad_rel_carve_q;
  reg [NUM_PORTS*COUNT_W-1:0] ad_rel_carve_port_q;
  reg ad_rel_carve_any_q;
  integer rp;
  wire ad_rel_carve_in = ad_rel0_carve || ad_rel1_carve;
  wire ad_clk_rel_carve;

  kp_clock_gate u_gate_rel_carve (
      .clk(clk),
      .gate_en(ad_rel_carve_in || ad_rel_carve_any_q),
      .test_en(scan_en),
      .gate_clk(ad_clk_rel_carve)
  );

  always @(posedge ad_clk_rel_carve or negedge rst_n) begin
    if (!rst_n) begin
      ad_rel_carve_q <= {(NQ * COUNT_W) {1'b0}};
      ad_rel_carve_port_q <= {(NUM_PORTS * COUNT_W) {1'b0}};
      ad_rel_carve_any_q <= 1'b0;
    end else begin
      for (rq = 0; rq < NQ; rq = rq + 1) begin
        ad_rel_carve_q[rq*COUNT_W+:COUNT_W] <=
            ((ad_rel1_carve && (lk_rel1_qid == rq[KP_QID_W-1:0])) ? {1'b0, lk_rel1_cells} : {COUNT_W{1'b0}}) +
            {{(COUNT_W - 1) {1'b0}}, ad_rel0_carve && (lk_rel0_qid == rq[KP_QID_W-1:0])};
      end
      for (rp = 0; rp < NUM_PORTS; rp = rp + 1) begin
        ad_rel_carve_port_q[rp*COUNT_W+:COUNT_W] <=
            ((ad_rel1_carve && ((lk_rel1_qid[KP_QID_W-1:KP_PRIO_W] & PORT_MASK) == rp[KP_PORT_W-1:0])) ?
            {1'b0, lk_rel1_cells} : {COUNT_W{1'b0}}) +
            {{(COUNT_W - 1) {1'b0}}, ad_rel0_carve && ((lk_rel0_qid[KP_QID_W-1:KP_PRIO_W] & PORT_MASK) ==
            rp[KP_PORT_W-1:0])};
      end
      ad_rel_carve_any_q <= ad_rel_carve_in;
    end
  end

  // release of the selected queue in this cycle, split from its own counters
  // the takes of the selected queue are summed from the queue itself, and
  // its released floor count is read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [REL_W-1:0] ad_rel_sel_s2 = release_split(
      ad_floor_used_s2, ad_shared_used_s2, ad_hdrm_used_s2, ad_count_sel_s2
  );
  wire [CNT_W-1:0] ad_floor_used_rel_sel = ad_rel_sel_s2[0+:CNT_W];
  // verilator lint_on UNUSEDSIGNAL
  wire [CNT_W-1:0] ad_shared_used_rel_sel = ad_rel_sel_s2[CNT_W+:CNT_W];
  wire [CNT_W-1:0] ad_hdrm_used_rel_sel = ad_rel_sel_s2[2*CNT_W+:CNT_W];
  wire ad_hdrm_short_sel = ad_rel_sel_s2[REL_W-2];
  wire ad_shared_short_sel = ad_rel_sel_s2[REL_W-1];
  wire [CNT_W-1:0] ad_count_sel_wide = {{(CNT_W - COUNT_W) {1'b0}}, ad_count_sel_s2};

  // floor part: all cells when the floor is full, else the cells past it,
  // formed in stage 1 from both candidates of the floor count
  wire [SPLIT_W-1:0] ad_split_s2 = ad_byp_floor_s2 ? ad_split_byp_s2 : ad_split_pre_s2;
  wire [CELLS_W-1:0] ad_excess_s2 = ad_split_s2;
  wire [CELLS_W-1:0] ad_excess_pre_s2 = ad_split_pre_s2;
  wire [CELLS_W-1:0] ad_excess_byp_s2 = ad_split_byp_s2;

  // decision
  kp_admit_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .qc_he_valid_s2(qc_he_valid_s2),
      .qc_known_s2(qc_known_s2),
      .qc_qp_over_s2(qc_qp_over_s2),
      .ad_roce_s2(ad_roce_s2),
      .ad_readrsp_s2(ad_readrsp_s2),
      .ad_qid_s2(ad_qid_s2),
      .ad_cells_s2(ad_cells_s2),
      .ad_dropmode_s2(ad_dropmode_s2),
      .ad_xoff_s2(ad_xoff_s2),
      .ad_lossless_s2(ad_lossless_s2),
      .ad_cap_room_s2(ad_cap_room_s2),
      .ad_headroom_s2(ad_headroom_s2),
      .ad_carve_size_s2(ad_carve_size_s2),
      .ad_excess_s2(ad_excess_s2),
      .ad_excess_pre_s2(ad_excess_pre_s2),
      .ad_excess_byp_s2(ad_excess_byp_s2),
      .ad_key_pre_s2(ad_key_pre_s2),
      .ad_key_byp_s2(ad_key_byp_s2),
      .ad_byp_any_s2(ad_byp_any_s2),
      .ad_byp_port_s2(ad_byp_port_s2),
      .ad_hdrm_port_used_pre_s2(ad_hdrm_port_used_pre_s2),
      .ad_hdrm_port_used_byp_s2(ad_hdrm_port_used_byp_s2),
      .ad_byp_carve_s2(ad_byp_carve_s2),
      .ad_carve_room_pre_s2(ad_carve_room_pre_s2),
      .ad_carve_room_byp_s2(ad_carve_room_byp_s2),
      .ad_rel_shared1(ad_rel_shared1),
      .ad_rel_shared0(ad_rel_shared0),
      .ad_rel_total_q(ad_rel_total_q),
      .lk_held_cells(lk_held_cells),
      .cs_shared_pool(cs_shared_pool),
      .ad_charge_s2(ad_charge_s2),
      .ad_charge_pool(ad_charge_pool),
      .ad_charge_shared(ad_charge_shared),
      .ad_charge_hdrm(ad_charge_hdrm),
      .ad_charge_carve(ad_charge_carve),
      .ad_carve_miss_s2(ad_carve_miss_s2),
      .ad_shared_total(ad_shared_total),
      .ad_charged_total(ad_charged_total),
      .ad_enq_valid(ad_enq_valid),
      .ad_enq_qid(ad_enq_qid),
      .ad_enq_hdrm(ad_enq_hdrm),
      .ad_drop_valid(ad_drop_valid),
      .ad_drop_qid(ad_drop_qid),
      .ad_drop_reason(ad_drop_reason),
      .ad_int_lossless(ad_int_lossless)
  );

  // The queue of the header event in stage 2 is flagged from a flop, so the
  // PFC unit can hold a queue in XOFF while its charge is being decided
  // without taking the decision into the pause state.
  integer pq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_pp_pending <= {NQ{1'b0}};
    end else begin
      for (pq = 0; pq < NQ; pq = pq + 1) begin
        ad_pp_pending[pq] <= qc_he_valid_s1 && (ad_sel_s1 == pq[SEL_W-1:0]);
      end
    end
  end

  assign ad_admit_s2   = ad_charge_s2;
  assign ad_force_s2   = ad_charge_pool && qc_qp_over_s2;
  assign ad_carve_s2   = ad_charge_carve;
  assign ad_qid_out_s2 = ad_sel_s2;
  assign ad_charged    = ad_charged_total;
  assign ad_pp_occ     = ad_occ;
  assign ad_pp_occ_all = ad_occ_all;

  // carve events by port, with the enqueue and drop reports
  reg [KP_AD_CARVE_EV_W-1:0] ad_carve_ev_s2;
  wire ad_carve_ev_any = |ad_carve_ev;
  wire ad_clk_carve_ev;
  integer ep;

  always @(*) begin
    ad_carve_ev_s2 = {KP_AD_CARVE_EV_W{1'b0}};
    ad_carve_ev_s2[KP_AD_CARVE_EV_ADMIT] = ad_charge_carve;
    ad_carve_ev_s2[KP_AD_CARVE_EV_MISS] = ad_carve_miss_s2;
  end

  kp_clock_gate u_gate_carve_ev (
      .clk(clk),
      .gate_en(qc_he_valid_s2 || ad_carve_ev_any),
      .test_en(scan_en),
      .gate_clk(ad_clk_carve_ev)
  );

  always @(posedge ad_clk_carve_ev or negedge rst_n) begin
    if (!rst_n) begin
      ad_carve_ev <= {(NUM_PORTS * KP_AD_CARVE_EV_W) {1'b0}};
    end else begin
      for (ep = 0; ep < NUM_PORTS; ep = ep + 1) begin
        ad_carve_ev[ep*KP_AD_CARVE_EV_W+:KP_AD_CARVE_EV_W] <= (ad_port_s2 == ep[KP_PORT_W-1:0]) ?
            ad_carve_ev_s2 : {KP_AD_CARVE_EV_W{1'b0}};
      end
    end
  end

  // charged values of the selected queue, each candidate in one sum and
  // picked by how far the release reaches
  wire [CNT_W-1:0] ad_cells_wide = {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2};
  wire [CNT_W-1:0] ad_excess_wide = {{(CNT_W - CELLS_W) {1'b0}}, ad_excess_s2};
  wire [CNT_W-1:0] ad_floor_used_chg = ad_shared_short_sel ?
      ad_floor_used_s2 + ad_hdrm_used_s2 + ad_shared_used_s2 + ad_cells_wide - ad_excess_wide - ad_count_sel_wide :
      ad_floor_used_s2 + ad_cells_wide - ad_excess_wide;
  wire [CNT_W-1:0] ad_shared_used_chg = !ad_hdrm_short_sel ? ad_shared_used_s2 + ad_excess_wide :
      ad_shared_short_sel ? ad_excess_wide :
      ad_hdrm_used_s2 + ad_shared_used_s2 + ad_excess_wide - ad_count_sel_wide;
  wire [CNT_W-1:0] ad_hdrm_used_chg = ad_hdrm_short_sel ? ad_excess_wide :
      ad_hdrm_used_s2 + ad_excess_wide - ad_count_sel_wide;
  wire [CNT_W-1:0] ad_occ_chg = ad_occ_s2 + {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2} - ad_count_sel_wide;
  wire [CNT_W-1:0] ad_occ_all_chg = ad_occ_all_s2 + {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2} -
      {{(CNT_W - COUNT_W) {1'b0}}, ad_count_all_sel_s2};

  // queue and port counters
  kp_admit_queue #(
      .NUM_PORTS(NUM_PORTS)
  ) u_queue (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ad_rel_count_q(ad_rel_count_q),
      .ad_rel_hit1_q(ad_rel_hit1_q),
      .ad_rel_hit0_q(ad_rel_hit0_q),
      .ad_rel_carve_q(ad_rel_carve_q),
      .ad_rel_carve_port_q(ad_rel_carve_port_q),
      .cs_floor(cs_floor),
      .ad_qid_s2(ad_qid_s2),
      .ad_port_s2(ad_port_s2),
      .ad_charge_s2(ad_charge_s2),
      .ad_charge_pool(ad_charge_pool),
      .ad_charge_shared(ad_charge_shared),
      .ad_charge_hdrm(ad_charge_hdrm),
      .ad_charge_carve(ad_charge_carve),
      .ad_cells_s2(ad_cells_s2),
      .ad_floor_used_chg(ad_floor_used_chg),
      .ad_shared_used_chg(ad_shared_used_chg),
      .ad_hdrm_used_chg(ad_hdrm_used_chg),
      .ad_occ_chg(ad_occ_chg),
      .ad_occ_all_chg(ad_occ_all_chg),
      .ad_excess_s2(ad_excess_s2),
      .ad_floor_used(ad_floor_used),
      .ad_shared_used(ad_shared_used),
      .ad_hdrm_used(ad_hdrm_used),
      .ad_occ(ad_occ),
      .ad_occ_all(ad_occ_all),
      .ad_floor_used_rel(ad_floor_used_rel),
      .ad_shared_used_rel(ad_shared_used_rel),
      .ad_hdrm_used_rel(ad_hdrm_used_rel),
      .ad_occ_rel(ad_occ_rel),
      .ad_occ_all_rel(ad_occ_all_rel),
      .ad_shared_left(ad_shared_left),
      .ad_hdrm_short(ad_hdrm_short),
      .ad_shared_short(ad_shared_short),
      .ad_floor_diff(ad_floor_diff),
      .ad_hdrm_port_used(ad_hdrm_port_used),
      .ad_hdrm_port_used_rel(ad_hdrm_port_used_rel),
      .ad_carve_port_used(ad_carve_port_used),
      .ad_carve_port_used_rel(ad_carve_port_used_rel),
      .ad_rel_hdrm1_port(ad_rel_hdrm1_port),
      .ad_rel_hdrm0_port(ad_rel_hdrm0_port),
      .ad_rel_shared1(ad_rel_shared1),
      .ad_rel_shared0(ad_rel_shared0),
      .ad_pp_hdrm_nz(ad_pp_hdrm_nz)
  );

  // stage 1 selects its counters after this cycle's releases; when the
  // stage 2 operation charges the same queue or port, its charged values
  // are kept beside them and chosen in stage 2
  reg [CNT_W-1:0] ad_hdrm_port_used_pre_s1;
  reg [CNT_W-1:0] ad_carve_port_used_pre_s1;
  reg [COUNT_W-1:0] ad_rel_hdrm1_sel;
  reg ad_rel_hdrm0_sel;
  reg [COUNT_W-1:0] ad_rel_carve_sel;

  always @(*) begin
    ad_hdrm_port_used_pre_s1 = {CNT_W{1'b0}};
    ad_carve_port_used_pre_s1 = {CNT_W{1'b0}};
    ad_rel_hdrm1_sel = {COUNT_W{1'b0}};
    ad_rel_hdrm0_sel = 1'b0;
    ad_rel_carve_sel = {COUNT_W{1'b0}};
    for (ps = 0; ps < NUM_PORTS; ps = ps + 1) begin
      if (ad_port_s1 == ps[KP_PORT_W-1:0]) begin
        ad_hdrm_port_used_pre_s1 = ad_hdrm_port_used_rel[ps*CNT_W+:CNT_W];
        ad_carve_port_used_pre_s1 = ad_carve_port_used_rel[ps*CNT_W+:CNT_W];
      end
      if (ad_port_s2 == ps[KP_PORT_W-1:0]) begin
        ad_rel_hdrm1_sel = ad_rel_hdrm1_port[ps*COUNT_W+:COUNT_W];
        ad_rel_hdrm0_sel = ad_rel_hdrm0_port[ps];
        ad_rel_carve_sel = ad_rel_carve_port_q[ps*COUNT_W+:COUNT_W];
      end
    end
  end

  // the carve count of the stage 2 port after this cycle, for a carved
  // decision of the same port behind it
  wire [CNT_W-1:0] ad_carve_port_used_rel_sel = ad_carve_port_used_s2 -
      {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_carve_sel};
  wire [CNT_W-1:0] ad_carve_port_used_chg_sel = ad_carve_port_used_rel_sel +
      {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2};
  wire [CNT_W-1:0] ad_carve_port_used_byp_s1 = ({CNT_W{ad_charge_carve}} & ad_carve_port_used_chg_sel) |
      ({CNT_W{!ad_charge_carve}} & ad_carve_port_used_rel_sel);

  // The room left in the carve is formed here for both candidates, so the
  // carve check of stage 2 is one compare and no add. The forwarded room is
  // read only after a carved charge of the same port, so it takes that charge.
  wire [CNT_W:0] ad_carve_room_pre_s1 = {1'b0, ad_carve_size_s1} - {1'b0, ad_carve_port_used_pre_s1};
  wire [CNT_W:0] ad_carve_room_byp_s1 = {1'b0, ad_carve_size_s1} - {1'b0, ad_carve_port_used_chg_sel};

  wire [CNT_W-1:0] ad_hdrm_port_used_rel_sel = ad_hdrm_port_used_s2 -
      {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_hdrm1_sel} -
      {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_sel};
  wire [CNT_W-1:0] ad_hdrm_port_used_chg_sel = ad_hdrm_port_used_s2 + ad_excess_wide -
      {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_hdrm1_sel} -
      {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_sel};
  // an AND-OR, so that synthesis keeps both sums and the decision stays
  // behind their carry chains
  wire [CNT_W-1:0] ad_hdrm_port_used_byp_s1 = ({CNT_W{ad_charge_hdrm}} & ad_hdrm_port_used_chg_sel) |
      ({CNT_W{!ad_charge_hdrm}} & ad_hdrm_port_used_rel_sel);

  // The floor split of the stage 1 queue. Its released floor count less its
  // floor comes from the queue counters, so only one short add follows the
  // select, which is an AND-OR so that synthesis cannot move the queues'
  // adders behind it. When the stage 2 operation charges the same queue, the split is
  // formed from the stage 2 counters and the floor registered with them,
  // which leaves the stage 1 select off that path altogether. The two
  // candidates are picked by an AND-OR rather than a multiplexer because
  // synthesis shares the adders behind a multiplexer and puts the select
  // back in front of them.
  reg [OVR_W-1:0] ad_floor_diff_s1;
  integer dq;

  always @(*) begin
    ad_floor_diff_s1 = {OVR_W{1'b0}};
    for (dq = 0; dq < NQ; dq = dq + 1) begin
      ad_floor_diff_s1 = ad_floor_diff_s1 |
          ({OVR_W{ad_sel_s1 == dq[SEL_W-1:0]}} & ad_floor_diff[dq*OVR_W+:OVR_W]);
    end
  end

  wire [SPLIT_W-1:0] ad_split_pre_s1 = floor_part(ad_floor_diff_s1, ad_cells_s1);
  wire [OVR_W-1:0] ad_fwd_diff_pre = floor_diff(
      ad_floor_used_pre_s2, ad_shared_used_pre_s2, ad_hdrm_used_pre_s2, ad_count_sel_s2, ad_cells_s2,
      ad_excess_pre_s2, ad_floor_s2
  );
  wire [OVR_W-1:0] ad_fwd_diff_byp = floor_diff(
      ad_floor_used_byp_s2, ad_shared_used_byp_s2, ad_hdrm_used_byp_s2, ad_count_sel_s2, ad_cells_s2,
      ad_excess_byp_s2, ad_floor_s2
  );
  wire [SPLIT_W-1:0] ad_split_fwd_pre_s1 = floor_part(ad_fwd_diff_pre, ad_cells_s1);
  wire [SPLIT_W-1:0] ad_split_fwd_byp_s1 = floor_part(ad_fwd_diff_byp, ad_cells_s1);
  wire [SPLIT_W-1:0] ad_split_byp_s1 = ({SPLIT_W{ad_byp_any_s2}} & ad_split_fwd_byp_s1) |
      ({SPLIT_W{!ad_byp_any_s2}} & ad_split_fwd_pre_s1);

  wire [KP_ALPHA_W-1:0] ad_alpha_s1 = cs_alpha[ad_sel_s1*KP_ALPHA_W+:KP_ALPHA_W];

  // shared key of the stage 1 queue
  // The released shared count is kept, zero or the shared left. Each one is
  // selected and shifted on its own and the key is picked last by the
  // queue's release flags, so the queue's release adder and its flags run
  // side by side instead of in series ahead of the select and the shift.
  // The selects are AND-ORs so that synthesis cannot share one shifter
  // behind a multiplexer.
  reg [CNT_W-1:0] ad_shared_used_sel_s1;
  reg [CNT_W-1:0] ad_shared_left_s1;
  reg ad_hdrm_short_s1;
  reg ad_shared_short_s1;
  integer kq;

  always @(*) begin
    ad_shared_used_sel_s1 = {CNT_W{1'b0}};
    ad_shared_left_s1 = {CNT_W{1'b0}};
    ad_hdrm_short_s1 = 1'b0;
    ad_shared_short_s1 = 1'b0;
    for (kq = 0; kq < NQ; kq = kq + 1) begin
      ad_shared_used_sel_s1 = ad_shared_used_sel_s1 |
          ({CNT_W{ad_sel_s1 == kq[SEL_W-1:0]}} & ad_shared_used[kq*CNT_W+:CNT_W]);
      ad_shared_left_s1 = ad_shared_left_s1 |
          ({CNT_W{ad_sel_s1 == kq[SEL_W-1:0]}} & ad_shared_left[kq*CNT_W+:CNT_W]);
      ad_hdrm_short_s1 = ad_hdrm_short_s1 | ((ad_sel_s1 == kq[SEL_W-1:0]) && ad_hdrm_short[kq]);
      ad_shared_short_s1 = ad_shared_short_s1 | ((ad_sel_s1 == kq[SEL_W-1:0]) && ad_shared_short[kq]);
    end
  end

  wire [KEY_W:0] ad_key_keep_s1 = shared_key(ad_shared_used_sel_s1, ad_alpha_s1);
  wire [KEY_W:0] ad_key_zero_s1 = shared_key({CNT_W{1'b0}}, ad_alpha_s1);
  wire [KEY_W:0] ad_key_left_s1 = shared_key(ad_shared_left_s1, ad_alpha_s1);
  wire ad_pick_keep_s1 = !ad_hdrm_short_s1;
  wire ad_pick_zero_s1 = ad_hdrm_short_s1 && ad_shared_short_s1;
  wire ad_pick_left_s1 = ad_hdrm_short_s1 && !ad_shared_short_s1;
  wire [KEY_W:0] ad_key_pre_s1 = ({(KEY_W + 1) {ad_pick_keep_s1}} & ad_key_keep_s1) |
      ({(KEY_W + 1) {ad_pick_zero_s1}} & ad_key_zero_s1) |
      ({(KEY_W + 1) {ad_pick_left_s1}} & ad_key_left_s1);
  wire [KEY_W:0] ad_key_chg_s1 = shared_key(ad_shared_used_chg, ad_alpha_s1);
  wire [KEY_W:0] ad_key_rel_s1 = shared_key(ad_shared_used_rel_sel, ad_alpha_s1);

  // releases arriving now are applied in the cycle this operation is in stage 2
  wire ad_next_hit0_s1 = lk_rel0_valid && (lk_rel0_qid == ad_qid_s1);
  wire ad_next_hit1_s1 = lk_rel1_valid && (lk_rel1_qid == ad_qid_s1);
  wire [COUNT_W-1:0] ad_count_sel_s1 = ((ad_next_hit1_s1 && !lk_rel1_carve) ? {1'b0, lk_rel1_cells} :
      {COUNT_W{1'b0}}) + {{(COUNT_W - 1) {1'b0}}, ad_next_hit0_s1 && !lk_rel0_carve};
  wire [COUNT_W-1:0] ad_count_all_sel_s1 = (ad_next_hit1_s1 ? {1'b0, lk_rel1_cells} : {COUNT_W{1'b0}}) +
      {{(COUNT_W - 1) {1'b0}}, ad_next_hit0_s1};

  always @(posedge ad_clk_s2) begin
    ad_count_sel_s2 <= ad_count_sel_s1;
    ad_count_all_sel_s2 <= ad_count_all_sel_s1;
    ad_key_pre_s2 <= ad_key_pre_s1;
    ad_key_byp_s2 <= ad_charge_shared ? ad_key_chg_s1 : ad_key_rel_s1;
    ad_split_pre_s2 <= ad_split_pre_s1;
    ad_split_byp_s2 <= ad_split_byp_s1;
    ad_floor_used_pre_s2 <= ad_floor_used_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_shared_used_pre_s2 <= ad_shared_used_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_hdrm_used_pre_s2 <= ad_hdrm_used_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_occ_pre_s2 <= ad_occ_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_hdrm_port_used_pre_s2 <= ad_hdrm_port_used_pre_s1;
    ad_floor_used_byp_s2 <= ad_floor_used_chg;
    ad_shared_used_byp_s2 <= ad_charge_shared ? ad_shared_used_chg : ad_shared_used_rel_sel;
    ad_hdrm_used_byp_s2 <= ad_charge_hdrm ? ad_hdrm_used_chg : ad_hdrm_used_rel_sel;
    ad_occ_byp_s2 <= ad_occ_chg;
    ad_hdrm_port_used_byp_s2 <= ad_hdrm_port_used_byp_s1;
    ad_occ_all_pre_s2 <= ad_occ_all_rel[ad_sel_s1*CNT_W+:CNT_W];
    ad_occ_all_byp_s2 <= ad_occ_all_chg;
    ad_carve_port_used_pre_s2 <= ad_carve_port_used_pre_s1;
    ad_carve_port_used_byp_s2 <= ad_carve_port_used_byp_s1;
    ad_carve_room_pre_s2 <= ad_carve_room_pre_s1;
    ad_carve_room_byp_s2 <= ad_carve_room_byp_s1;
  end

  // Each counter has its own forward select, set only when the charge
  // changes that counter. A counter the charge leaves alone has its stage 1
  // value right, and the selects differ, so synthesis keeps them apart and
  // each has a small fan-out. A carved charge changes the carve counters and
  // the whole occupancy only, so it sets no select of the other pools.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_byp_floor_s2  <= 1'b0;
      ad_byp_shared_s2 <= 1'b0;
      ad_byp_hdrm_s2   <= 1'b0;
      ad_byp_occ_s2    <= 1'b0;
      ad_byp_port_s2   <= 1'b0;
      ad_byp_all_s2    <= 1'b0;
      ad_byp_carve_s2  <= 1'b0;
    end else begin
      ad_byp_floor_s2  <= ad_charge_pool && (ad_sel_s2 == ad_sel_s1) && (ad_excess_s2 != ad_cells_s2);
      ad_byp_shared_s2 <= ad_charge_shared && (ad_sel_s2 == ad_sel_s1);
      ad_byp_hdrm_s2   <= ad_charge_hdrm && (ad_sel_s2 == ad_sel_s1);
      ad_byp_occ_s2    <= ad_charge_pool && (ad_sel_s2 == ad_sel_s1);
      ad_byp_port_s2   <= ad_charge_hdrm && (ad_port_s2 == ad_port_s1);
      ad_byp_all_s2    <= ad_charge_s2 && (ad_sel_s2 == ad_sel_s1);
      ad_byp_carve_s2  <= ad_charge_carve && (ad_port_s2 == ad_port_s1);
    end
  end

endmodule
