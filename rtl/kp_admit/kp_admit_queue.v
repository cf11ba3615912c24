module kp_admit_queue (
    clk,
    rst_n,
    ad_rel_count_q,
    ad_rel_hit1_q,
    ad_rel_hit0_q,
    cs_floor,
    ad_qid_s2,
    ad_port_s2,
    ad_charge_s2,
    ad_charge_shared,
    ad_charge_hdrm,
    ad_fu_chg,
    ad_su_chg,
    ad_hu_chg,
    ad_occ_chg,
    ad_r_s2,
    ad_floor_used,
    ad_shared_used,
    ad_hdrm_used,
    ad_occ,
    ad_fu_rel,
    ad_su_rel,
    ad_hu_rel,
    ad_occ_rel,
    ad_hs_left,
    ad_h_short,
    ad_hs_short,
    ad_floor_diff,
    ad_hdrm_port_used,
    ad_hpu_rel,
    ad_rel_hdrm1_port,
    ad_rel_hdrm0_port,
    ad_rel_shared1,
    ad_rel_shared0,
    ad_pp_hdrm_nz
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_admit_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;

  input wire clk;
  input wire rst_n;
  input wire [NQ*K_W-1:0] ad_rel_count_q;
  input wire [NQ-1:0] ad_rel_hit1_q;
  input wire [NQ-1:0] ad_rel_hit0_q;
  input wire [NQ*CNT_W-1:0] cs_floor;
  input wire [KP_QID_W-1:0] ad_qid_s2;
  input wire [KP_PORT_W-1:0] ad_port_s2;
  input wire ad_charge_s2;
  input wire ad_charge_shared;
  input wire ad_charge_hdrm;
  input wire [CNT_W-1:0] ad_fu_chg;
  input wire [CNT_W-1:0] ad_su_chg;
  input wire [CNT_W-1:0] ad_hu_chg;
  input wire [CNT_W-1:0] ad_occ_chg;
  input wire [N_W-1:0] ad_r_s2;
  output wire [NQ*CNT_W-1:0] ad_floor_used;
  output wire [NQ*CNT_W-1:0] ad_shared_used;
  output wire [NQ*CNT_W-1:0] ad_hdrm_used;
  output wire [NQ*CNT_W-1:0] ad_occ;
  output wire [NQ*CNT_W-1:0] ad_fu_rel;
  output wire [NQ*CNT_W-1:0] ad_su_rel;
  output wire [NQ*CNT_W-1:0] ad_hu_rel;
  output wire [NQ*CNT_W-1:0] ad_occ_rel;
  output wire [NQ*CNT_W-1:0] ad_hs_left;
  output wire [NQ-1:0] ad_h_short;
  output wire [NQ-1:0] ad_hs_short;
  output wire [NQ*OVR_W-1:0] ad_floor_diff;
  output wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used;
  output wire [NUM_PORTS*CNT_W-1:0] ad_hpu_rel;
  output reg [NUM_PORTS*K_W-1:0] ad_rel_hdrm1_port;
  output reg [NUM_PORTS-1:0] ad_rel_hdrm0_port;
  output reg [K_W-1:0] ad_rel_shared1;
  output reg ad_rel_shared0;
  output wire [NQ-1:0] ad_pp_hdrm_nz;

  // verilator lint_off UNUSEDSIGNAL
  `include "kp_admit_func.vh"
  // verilator lint_on UNUSEDSIGNAL

  wire [K_W-1:0] ad_rel_h1[0:NQ-1];
  wire [K_W-1:0] ad_rel_s1[0:NQ-1];
  wire ad_rel_h0[0:NQ-1];
  wire ad_rel_s0[0:NQ-1];
  wire [CNT_W-1:0] ad_r_w = {{(CNT_W - N_W) {1'b0}}, ad_r_s2};

  // queue counters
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
      wire [CNT_W-1:0] hs_left = hu + su - {{(CNT_W - K_W) {1'b0}}, count};
      wire touch = (count != {K_W{1'b0}}) || (mine && ad_charge_s2);
      wire gclk;

      // The released floor count less the floor is formed here, ahead of the
      // stage 1 select, so the select is followed by one short add.
      assign ad_floor_diff[q*OVR_W+:OVR_W] = floor_diff(
          fu, su, hu, count, {N_W{1'b0}}, {N_W{1'b0}}, cs_floor[q*CNT_W+:CNT_W]
      );

      // the counted release and a lone single release are summed apart
      assign ad_rel_h1[q] = hit1 ? take_h : {K_W{1'b0}};
      assign ad_rel_s1[q] = hit1 ? take_s : {K_W{1'b0}};
      assign ad_rel_h0[q] = hit0 && take_h[0];
      assign ad_rel_s0[q] = hit0 && take_s[0];
      assign ad_fu_rel[q*CNT_W+:CNT_W] = fu_rel;
      assign ad_su_rel[q*CNT_W+:CNT_W] = su_rel;
      assign ad_hu_rel[q*CNT_W+:CNT_W] = hu_rel;
      assign ad_occ_rel[q*CNT_W+:CNT_W] = occ_rel;

      // the shared count after the release and what it is picked by, for the
      // stage 1 key
      assign ad_hs_left[q*CNT_W+:CNT_W] = hs_left;
      assign ad_h_short[q] = split[REL_W-2];
      assign ad_hs_short[q] = split[REL_W-1];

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
      assign ad_pp_hdrm_nz[q] = hu_nz;
    end
  endgenerate

  // port and global sums of released cells
  // only the queues of the two releases take cells, so each sum is an OR
  integer i;
  integer p;

  always @(*) begin
    ad_rel_shared1 = {K_W{1'b0}};
    ad_rel_shared0 = 1'b0;
    ad_rel_hdrm1_port = {(NUM_PORTS * K_W) {1'b0}};
    ad_rel_hdrm0_port = {NUM_PORTS{1'b0}};
    for (i = 0; i < NQ; i = i + 1) begin
      p = i / KP_PRIOS;
      ad_rel_shared1 = ad_rel_shared1 | ad_rel_s1[i];
      ad_rel_shared0 = ad_rel_shared0 | ad_rel_s0[i];
      ad_rel_hdrm1_port[p*K_W+:K_W] = ad_rel_hdrm1_port[p*K_W+:K_W] | ad_rel_h1[i];
      ad_rel_hdrm0_port[p] = ad_rel_hdrm0_port[p] | ad_rel_h0[i];
    end
  end

  // port headroom counters
  genvar pt;
  generate
    for (pt = 0; pt < NUM_PORTS; pt = pt + 1) begin : g_port
      wire mine = (ad_port_s2 == pt);
      reg [CNT_W-1:0] hpu;
      wire [CNT_W-1:0] hpu_rel = hpu - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_port[pt*K_W+:K_W]} -
          {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_port[pt]};
      wire [CNT_W-1:0] hpu_chg = hpu + ad_r_w - {{(CNT_W - K_W) {1'b0}}, ad_rel_hdrm1_port[pt*K_W+:K_W]} -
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

endmodule
