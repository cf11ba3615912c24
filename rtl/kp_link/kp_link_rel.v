module kp_link_rel (
    clk,
    rst_n,
    scan_en,
    rl_add_valid,
    rl_add_qid,
    rl_add_cells,
    rl_add_carve,
    un_push_valid,
    un_push_ready,
    un_push_data,
    lk_rel1_valid,
    lk_rel1_qid,
    lk_rel1_cells,
    lk_rel1_carve,
    lk_unch_valid,
    lk_unch_data,
    qc_unch_ready,
    rl_busy
);

  parameter UNCH_DEPTH = 8;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CC_W = KP_PKT_CELLS_W;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire rl_add_valid;
  input wire [KP_QID_W-1:0] rl_add_qid;
  input wire [CC_W-1:0] rl_add_cells;
  input wire rl_add_carve;
  input wire un_push_valid;
  output wire un_push_ready;
  input wire [KP_UN_W-1:0] un_push_data;
  output wire lk_rel1_valid;
  output wire [KP_QID_W-1:0] lk_rel1_qid;
  output wire [CC_W-1:0] lk_rel1_cells;
  output wire lk_rel1_carve;
  output wire lk_unch_valid;
  output wire [KP_UN_W-1:0] lk_unch_data;
  input wire qc_unch_ready;
  output wire rl_busy;

  // one counted release a cycle, at most one packet is resolved per cycle
  reg rel_valid_q;
  reg [KP_QID_W-1:0] rel_qid_q;
  reg [CC_W-1:0] rel_cells_q;
  reg rel_carve_q;
  wire rel_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
    end else begin
      rel_valid_q <= rl_add_valid;
    end
  end

  // release fields, clocked only on a release
  kp_clock_gate u_rel_gate (
      .clk(clk),
      .gate_en(rl_add_valid),
      .test_en(scan_en),
      .gate_clk(rel_clk)
  );

  always @(posedge rel_clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_qid_q   <= {KP_QID_W{1'b0}};
      rel_cells_q <= {CC_W{1'b0}};
      rel_carve_q <= 1'b0;
    end else begin
      rel_qid_q   <= rl_add_qid;
      rel_cells_q <= rl_add_cells;
      rel_carve_q <= rl_add_carve;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(UNCH_DEPTH):0] unch_count;
  wire unch_full;
  wire unch_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  kp_fifo #(
      .WIDTH(KP_UN_W),
      .DEPTH(UNCH_DEPTH)
  ) u_unch (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(un_push_valid),
      .wr_ready(un_push_ready),
      .wr_data(un_push_data),
      .rd_valid(lk_unch_valid),
      .rd_ready(qc_unch_ready),
      .rd_data(lk_unch_data),
      .count(unch_count),
      .full(unch_full),
      .empty(unch_empty)
  );

  assign lk_rel1_valid = rel_valid_q;
  assign lk_rel1_qid = rel_qid_q;
  assign lk_rel1_cells = rel_cells_q;
  assign lk_rel1_carve = rel_carve_q;
  assign rl_busy = rel_valid_q || lk_unch_valid;

endmodule
