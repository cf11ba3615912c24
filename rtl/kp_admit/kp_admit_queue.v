module kp_admit_queue (
    clk,
    rst_n,
    scan_en,
    ad_rel_count_q,
    ad_rel_hit1_q,
    ad_rel_hit0_q,
    ad_rel_carve_q,
    ad_rel_carve_port_q,
    cs_floor,
    ad_qid_s2,
    ad_port_s2,
    ad_charge_s2,
    ad_charge_pool,
    ad_charge_shared,
    ad_charge_hdrm,
    ad_charge_carve,
    ad_cells_s2,
    ad_floor_used_chg,
    ad_shared_used_chg,
    ad_hdrm_used_chg,
    ad_occ_chg,
    ad_occ_all_chg,
    ad_excess_s2,
    ad_floor_used,
    ad_shared_used,
    ad_hdrm_used,
    ad_occ,
    ad_occ_all,
    ad_floor_used_rel,
    ad_shared_used_rel,
    ad_hdrm_used_rel,
    ad_occ_rel,
    ad_occ_all_rel,
    ad_shared_left,
    ad_hdrm_short,
    ad_shared_short,
    ad_floor_diff,
    ad_hdrm_port_used,
    ad_hdrm_port_used_rel,
    ad_carve_port_used,
    ad_carve_port_used_rel,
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
  input wire scan_en;
  input wire [NQ*COUNT_W-1:0] ad_rel_count_q;
  input wire [NQ-1:0] ad_rel_hit1_q;
  input wire [NQ-1:0] ad_rel_hit0_q;
  input wire [NQ*COUNT_W-1:0] ad_rel_carve_q;
  input wire [NUM_PORTS*COUNT_W-1:0] ad_rel_carve_port_q;
  input wire [NQ*CNT_W-1:0] cs_floor;
  input wire [KP_QID_W-1:0] ad_qid_s2;
  input wire [KP_PORT_W-1:0] ad_port_s2;
  input wire ad_charge_s2;
  input wire ad_charge_pool;
  input wire ad_charge_shared;
  input wire ad_charge_hdrm;
  input wire ad_charge_carve;
  input wire [CELLS_W-1:0] ad_cells_s2;
  input wire [CNT_W-1:0] ad_floor_used_chg;
  input wire [CNT_W-1:0] ad_shared_used_chg;
  input wire [CNT_W-1:0] ad_hdrm_used_chg;
  input wire [CNT_W-1:0] ad_occ_chg;
  input wire [CNT_W-1:0] ad_occ_all_chg;
  input wire [CELLS_W-1:0] ad_excess_s2;
  output wire [NQ*CNT_W-1:0] ad_floor_used;
  output wire [NQ*CNT_W-1:0] ad_shared_used;
  output wire [NQ*CNT_W-1:0] ad_hdrm_used;
  output wire [NQ*CNT_W-1:0] ad_occ;
  output wire [NQ*CNT_W-1:0] ad_occ_all;
  output wire [NQ*CNT_W-1:0] ad_floor_used_rel;
  output wire [NQ*CNT_W-1:0] ad_shared_used_rel;
  output wire [NQ*CNT_W-1:0] ad_hdrm_used_rel;
  output wire [NQ*CNT_W-1:0] ad_occ_rel;
  output wire [NQ*CNT_W-1:0] ad_occ_all_rel;
  output wire [NQ*CNT_W-1:0] ad_shared_left;
  output wire [NQ-1:0] ad_hdrm_short;
  output wire [NQ-1:0] ad_shared_short;
  output wire [NQ*OVR_W-1:0] ad_floor_diff;
  output wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used;
  output wire [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used_rel;
  output wire [NUM_PORTS*CNT_W-1:0] ad_carve_port_used;
  output wire [NUM_PORTS*CNT_W-1:0] ad_carve_port_used_rel;
  output reg [NUM_PORTS*COUNT_W-1:0] ad_rel_hdrm1_port;
  output reg [NUM_PORTS-1:0] ad_rel_hdrm0_port;
  output reg [COUNT_W-1:0] ad_rel_shared1;
  output reg ad_rel_shared0;
  output wire [NQ-1:0] ad_pp_hdrm_nz;

  // verilator lint_off UNUSEDSIGNAL
  `include "kp_admit_func.vh"
  // verilator lint_on UNUSEDSIGNAL

  wire [COUNT_W-1:0] ad_take_hdrm1[0:NQ-1];
  wire [COUNT_W-1:0] ad_take_shared1[0:NQ-1];
  wire ad_take_hdrm0[0:NQ-1];
  wire ad_take_shared0[0:NQ-1];
  wire [CNT_W-1:0] ad_excess_wide = {{(CNT_W - CELLS_W) {1'b0}}, ad_excess_s2};
  wire [CNT_W-1:0] ad_cells_wide = {{(CNT_W - CELLS_W) {1'b0}}, ad_cells_s2};

  // queue counters
  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_queue
      wire hit0 = ad_rel_hit0_q[q];
      wire hit1 = ad_rel_hit1_q[q];
      wire [COUNT_W-1:0] count = ad_rel_count_q[q*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] carve_count = ad_rel_carve_q[q*COUNT_W+:COUNT_W];
      wire mine = (ad_qid_s2 == q);
      reg [CNT_W-1:0] floor_used;
      reg [CNT_W-1:0] shared_used;
      reg [CNT_W-1:0] headroom_used;
      reg [CNT_W-1:0] occ;
      reg [CNT_W-1:0] occ_all;
      wire headroom_nonzero = |headroom_used;

      // verilator lint_off UNUSEDSIGNAL
      wire [REL_W-1:0] split = release_split(floor_used, shared_used, headroom_used, count);
      // verilator lint_on UNUSEDSIGNAL
      wire [CNT_W-1:0] floor_used_rel = split[0+:CNT_W];
      wire [CNT_W-1:0] shared_used_rel = split[CNT_W+:CNT_W];
      wire [CNT_W-1:0] headroom_used_rel = split[2*CNT_W+:CNT_W];
      wire [COUNT_W-1:0] take_headroom = split[3*CNT_W+:COUNT_W];
      wire [COUNT_W-1:0] take_shared = split[3*CNT_W+COUNT_W+:COUNT_W];
      wire [CNT_W-1:0] occ_rel = occ - {{(CNT_W - COUNT_W) {1'b0}}, count};
      wire [CNT_W-1:0] occ_all_rel = occ_all - {{(CNT_W - COUNT_W) {1'b0}}, count} -
          {{(CNT_W - COUNT_W) {1'b0}}, carve_count};
      wire [CNT_W-1:0] shared_left = headroom_used + shared_used - {{(CNT_W - COUNT_W) {1'b0}}, count};
      wire touch = (count != {COUNT_W{1'b0}}) || (carve_count != {COUNT_W{1'b0}}) || (mine && ad_charge_s2);
      wire gclk;

      // The released floor count less the floor is formed here, ahead of the
      // stage 1 select, so the select is followed by one short add.
      assign ad_floor_diff[q*OVR_W+:OVR_W] = floor_diff(
          floor_used, shared_used, headroom_used, count, {CELLS_W{1'b0}}, {CELLS_W{1'b0}},
          cs_floor[q*CNT_W+:CNT_W]
      );

      // the counted release and a lone single release are summed apart
      assign ad_take_hdrm1[q] = hit1 ? take_headroom : {COUNT_W{1'b0}};
      assign ad_take_shared1[q] = hit1 ? take_shared : {COUNT_W{1'b0}};
      assign ad_take_hdrm0[q] = hit0 && take_headroom[0];
      assign ad_take_shared0[q] = hit0 && take_shared[0];
      assign ad_floor_used_rel[q*CNT_W+:CNT_W] = floor_used_rel;
      assign ad_shared_used_rel[q*CNT_W+:CNT_W] = shared_used_rel;
      assign ad_hdrm_used_rel[q*CNT_W+:CNT_W] = headroom_used_rel;
      assign ad_occ_rel[q*CNT_W+:CNT_W] = occ_rel;
      assign ad_occ_all_rel[q*CNT_W+:CNT_W] = occ_all_rel;

      // the shared count after the release and what it is picked by, for the
      // stage 1 key
      assign ad_shared_left[q*CNT_W+:CNT_W] = shared_left;
      assign ad_hdrm_short[q] = split[REL_W-2];
      assign ad_shared_short[q] = split[REL_W-1];

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(touch),
          .test_en(scan_en),
          .gate_clk(gclk)
      );

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) begin
          floor_used    <= {CNT_W{1'b0}};
          shared_used   <= {CNT_W{1'b0}};
          headroom_used <= {CNT_W{1'b0}};
          occ           <= {CNT_W{1'b0}};
          occ_all       <= {CNT_W{1'b0}};
        end else begin
          floor_used    <= (mine && ad_charge_pool) ? ad_floor_used_chg : floor_used_rel;
          shared_used   <= (mine && ad_charge_shared) ? ad_shared_used_chg : shared_used_rel;
          headroom_used <= (mine && ad_charge_hdrm) ? ad_hdrm_used_chg : headroom_used_rel;
          occ           <= (mine && ad_charge_pool) ? ad_occ_chg : occ_rel;
          occ_all       <= (mine && ad_charge_s2) ? ad_occ_all_chg : occ_all_rel;
        end
      end

      assign ad_floor_used[q*CNT_W+:CNT_W] = floor_used;
      assign ad_shared_used[q*CNT_W+:CNT_W] = shared_used;
      assign ad_hdrm_used[q*CNT_W+:CNT_W] = headroom_used;
      assign ad_occ[q*CNT_W+:CNT_W] = occ;
      assign ad_occ_all[q*CNT_W+:CNT_W] = occ_all;
      assign ad_pp_hdrm_nz[q] = headroom_nonzero;
    end
  endgenerate

  // port and global sums of released cells
  // only the queues of the two releases take cells, so each sum is an OR
  integer i;
  integer p;

  always @(*) begin
    ad_rel_shared1 = {COUNT_W{1'b0}};
    ad_rel_shared0 = 1'b0;
    ad_rel_hdrm1_port = {(NUM_PORTS * COUNT_W) {1'b0}};
    ad_rel_hdrm0_port = {NUM_PORTS{1'b0}};
    for (i = 0; i < NQ; i = i + 1) begin
      p = i / KP_PRIOS;
      ad_rel_shared1 = ad_rel_shared1 | ad_take_shared1[i];
      ad_rel_shared0 = ad_rel_shared0 | ad_take_shared0[i];
      ad_rel_hdrm1_port[p*COUNT_W+:COUNT_W] = ad_rel_hdrm1_port[p*COUNT_W+:COUNT_W] | ad_take_hdrm1[i];
      ad_rel_hdrm0_port[p] = ad_rel_hdrm0_port[p] | ad_take_hdrm0[i];
    end
  end

  // port headroom counters
  genvar pt;
  generate
    for (pt = 0; pt < NUM_PORTS; pt = pt + 1) begin : g_port
      wire mine = (ad_port_s2 == pt);
      reg [CNT_W-1:0] headroom_used;
      wire [CNT_W-1:0] headroom_used_rel = headroom_used -
          {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_hdrm1_port[pt*COUNT_W+:COUNT_W]} -
          {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_port[pt]};
      wire [CNT_W-1:0] headroom_used_chg = headroom_used + ad_excess_wide -
          {{(CNT_W - COUNT_W) {1'b0}}, ad_rel_hdrm1_port[pt*COUNT_W+:COUNT_W]} -
          {{(CNT_W - 1) {1'b0}}, ad_rel_hdrm0_port[pt]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          headroom_used <= {CNT_W{1'b0}};
        end else begin
          headroom_used <= (mine && ad_charge_hdrm) ? headroom_used_chg : headroom_used_rel;
        end
      end

      assign ad_hdrm_port_used[pt*CNT_W+:CNT_W] = headroom_used;
      assign ad_hdrm_port_used_rel[pt*CNT_W+:CNT_W] = headroom_used_rel;
    end
  endgenerate

  // port carve counters
  genvar cp;
  generate
    for (cp = 0; cp < NUM_PORTS; cp = cp + 1) begin : g_carve
      wire mine = (ad_port_s2 == cp);
      wire [COUNT_W-1:0] count = ad_rel_carve_port_q[cp*COUNT_W+:COUNT_W];
      reg [CNT_W-1:0] carve_used;
      wire [CNT_W-1:0] carve_used_rel = carve_used - {{(CNT_W - COUNT_W) {1'b0}}, count};
      wire touch = (count != {COUNT_W{1'b0}}) || (mine && ad_charge_carve);
      wire gclk;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(touch),
          .test_en(scan_en),
          .gate_clk(gclk)
      );

      always @(posedge gclk or negedge rst_n) begin
        if (!rst_n) begin
          carve_used <= {CNT_W{1'b0}};
        end else begin
          carve_used <= (mine && ad_charge_carve) ? carve_used_rel + ad_cells_wide : carve_used_rel;
        end
      end

      assign ad_carve_port_used[cp*CNT_W+:CNT_W] = carve_used;
      assign ad_carve_port_used_rel[cp*CNT_W+:CNT_W] = carve_used_rel;
    end
  endgenerate

endmodule
