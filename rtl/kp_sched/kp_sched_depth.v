module kp_sched_depth (
  clk,
  rst_n,
  scan_en,
  lk_rd_valid,
  lk_rd_first,
  lk_rd_len,
  bf_rd_ready,
  bf_rd_fire,
  bf_rd_rl,
  ad_pp_occ_all,
  cs_telem_en,
  sc_tm_valid,
  sc_tm_en,
  sc_tm_deq
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
`include "kp_params.vh"
`include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam SEL_W = $clog2(NQ);
  localparam FCS_BYTES = 4;
  localparam CELL_SHIFT = $clog2(KP_CELL_BYTES);
  localparam SUM_W = KP_LEN_W + 1;
  localparam CELLS_W = SUM_W - CELL_SHIFT;
  localparam [SUM_W-1:0] CELL_ROUND = FCS_BYTES + KP_CELL_BYTES - 1;
  localparam DIFF_W = KP_CNT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire lk_rd_valid;
  input wire lk_rd_first;
  input wire [KP_LEN_W-1:0] lk_rd_len;
  input wire bf_rd_ready;
  input wire bf_rd_fire;
  // the carve flag of the release tag is not needed for the depth
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_RL_W-1:0] bf_rd_rl;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NQ*KP_CNT_W-1:0] ad_pp_occ_all;
  input wire [NUM_PORTS-1:0] cs_telem_en;
  output wire sc_tm_valid;
  output wire sc_tm_en;
  output wire [KP_DEPTH_W-1:0] sc_tm_deq;

  integer p;

  // copy of the request that the banks hold
  // A read can wait in the banks while a write takes its bank, so the first
  // flag and the stored cells of the request are kept here until it fires.
  wire sc_rq_take = lk_rd_valid && bf_rd_ready;
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] sc_rq_sum = {1'b0, lk_rd_len} + CELL_ROUND;
  // verilator lint_on UNUSEDSIGNAL
  wire sc_rq_clk;
  reg sc_rq_first_q;
  reg [CELLS_W-1:0] sc_rq_cells_q;

  kp_clock_gate u_rq_gate (
    .clk(clk),
    .gate_en(sc_rq_take),
    .test_en(scan_en),
    .gate_clk(sc_rq_clk)
  );

  always @(posedge sc_rq_clk) begin
    sc_rq_first_q <= lk_rd_first;
    sc_rq_cells_q <= sc_rq_sum[SUM_W-1:CELL_SHIFT];
  end

  // first cell read
  wire sc_first_fire = bf_rd_fire && sc_rq_first_q;
  wire [KP_PORT_W-1:0] sc_fire_port = bf_rd_rl[KP_RL_PORT_LSB+:KP_PORT_W];
  wire [KP_PRIO_W-1:0] sc_fire_prio = bf_rd_rl[KP_RL_APRIO_LSB+:KP_PRIO_W];
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_QID_W-1:0] sc_fire_qid = {sc_fire_port, sc_fire_prio};
  // verilator lint_on UNUSEDSIGNAL
  reg sc_fire_en;

  always @(*) begin
    sc_fire_en = 1'b0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (sc_fire_port == p[KP_PORT_W-1:0]) begin
        sc_fire_en = cs_telem_en[p];
      end
    end
  end

  // stage valids
  reg sc_valid_s1;
  reg sc_valid_s2;
  wire sc_ctl_clk;

  kp_clock_gate u_ctl_gate (
    .clk(clk),
    .gate_en(sc_first_fire || sc_valid_s1 || sc_valid_s2),
    .test_en(scan_en),
    .gate_clk(sc_ctl_clk)
  );

  always @(posedge sc_ctl_clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s1 <= 1'b0;
      sc_valid_s2 <= 1'b0;
    end else begin
      sc_valid_s1 <= sc_first_fire;
      sc_valid_s2 <= sc_valid_s1;
    end
  end

  // stage 1: accounting queue, enable and cells of the packet
  wire sc_clk_s1;
  reg [SEL_W-1:0] sc_qid_s1;
  reg sc_en_s1;
  reg [CELLS_W-1:0] sc_cells_s1;

  kp_clock_gate u_gate_s1 (
    .clk(clk),
    .gate_en(sc_first_fire),
    .test_en(scan_en),
    .gate_clk(sc_clk_s1)
  );

  always @(posedge sc_clk_s1) begin
    sc_qid_s1 <= sc_fire_qid[SEL_W-1:0];
    sc_en_s1 <= sc_fire_en;
    sc_cells_s1 <= sc_rq_cells_q;
  end

  // stage 2: occupancy of that queue
  // The counters take a release two cycles after its read, so in this cycle
  // they hold every read before the first cell and not the first cell itself.
  wire sc_clk_s2;
  reg [KP_CNT_W-1:0] sc_occ_s2;
  reg sc_en_s2;
  reg [CELLS_W-1:0] sc_cells_s2;

  kp_clock_gate u_gate_s2 (
    .clk(clk),
    .gate_en(sc_valid_s1),
    .test_en(scan_en),
    .gate_clk(sc_clk_s2)
  );

  always @(posedge sc_clk_s2) begin
    sc_occ_s2 <= ad_pp_occ_all[sc_qid_s1*KP_CNT_W+:KP_CNT_W];
    sc_en_s2 <= sc_en_s1;
    sc_cells_s2 <= sc_cells_s1;
  end

  // stage 3: less the packet's own cells, floored and saturated
  wire [DIFF_W-1:0] sc_diff_s2 = {1'b0, sc_occ_s2} - {{(DIFF_W - CELLS_W) {1'b0}}, sc_cells_s2};
  wire sc_below_s2 = sc_diff_s2[DIFF_W-1];
  wire sc_above_s2 = |sc_diff_s2[DIFF_W-2:KP_DEPTH_W];

  assign sc_tm_valid = sc_valid_s2;
  assign sc_tm_en = sc_en_s2;
  assign sc_tm_deq = sc_below_s2 ? {KP_DEPTH_W{1'b0}} : sc_above_s2 ? KP_DEPTH_MAX : sc_diff_s2[KP_DEPTH_W-1:0];

endmodule
