module kp_buf_out (
    clk,
    rst_n,
    scan_en,
    bf_rd_fire,
    bf_rd_bank,
    bf_rd_side,
    bf_bank_rdata,
    bf_out_valid,
    bf_out_data,
    bf_out_side,
    bf_out_ecc_err,
    bf_ev_ecc_corr,
    bf_ev_ecc_uncorr,
    bf_out_busy
);

  `include "kp_params.vh"
  `include "kp_records.vh"

  localparam LANE_W = 64;
  localparam CHECK_W = 8;
  localparam CODE_W = LANE_W + CHECK_W;

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  input wire bf_rd_fire;
  input wire [KP_BANK_W-1:0] bf_rd_bank;
  input wire [KP_RS_W-1:0] bf_rd_side;
  input wire [KP_BANKS*KP_BANK_WORD_W-1:0] bf_bank_rdata;

  output wire bf_out_valid;
  output wire [KP_CELL_W-1:0] bf_out_data;
  output wire [KP_RS_W-1:0] bf_out_side;
  output wire bf_out_ecc_err;
  output wire bf_ev_ecc_corr;
  output wire bf_ev_ecc_uncorr;
  output wire bf_out_busy;

  // bank access cycle
  // a read fired in the bank choice cycle reaches its bank in the next cycle
  // through the access registers of kp_buf
  reg bf_valid_s0;
  reg [KP_BANK_W-1:0] bf_bank_s0;
  reg [KP_RS_W-1:0] bf_side_s0;
  wire bf_gclk_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid_s0 <= 1'b0;
      bf_bank_s0  <= {KP_BANK_W{1'b0}};
    end else begin
      bf_valid_s0 <= bf_rd_fire;
      if (bf_rd_fire) begin
        bf_bank_s0 <= bf_rd_bank;
      end
    end
  end

  kp_clock_gate u_gate_s0 (
      .clk(clk),
      .gate_en(bf_rd_fire),
      .test_en(scan_en),
      .gate_clk(bf_gclk_s0)
  );

  always @(posedge bf_gclk_s0) begin
    bf_side_s0 <= bf_rd_side;
  end

  // bank word cycle
  reg bf_valid_s1;
  reg [KP_BANK_W-1:0] bf_bank_s1;
  reg [KP_RS_W-1:0] bf_side_s1;
  wire bf_gclk_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid_s1 <= 1'b0;
      bf_bank_s1  <= {KP_BANK_W{1'b0}};
    end else begin
      bf_valid_s1 <= bf_valid_s0;
      if (bf_valid_s0) begin
        bf_bank_s1 <= bf_bank_s0;
      end
    end
  end

  kp_clock_gate u_gate_s1 (
      .clk(clk),
      .gate_en(bf_valid_s0),
      .test_en(scan_en),
      .gate_clk(bf_gclk_s1)
  );

  always @(posedge bf_gclk_s1) begin
    bf_side_s1 <= bf_side_s0;
  end

  // bank select and lane syndromes
  // The syndromes are formed on the way into stage 2, so that stage 3 only
  // matches eight registered bits per lane and the error flags do not wait
  // for the check trees of the whole cell.
  wire [KP_BANK_WORD_W-1:0] bf_code_s1;
  wire [KP_ECC_LANES*CHECK_W-1:0] bf_syn_s1;

  assign bf_code_s1 = bf_bank_rdata[bf_bank_s1*KP_BANK_WORD_W+:KP_BANK_WORD_W];

  genvar lane;
  generate
    for (lane = 0; lane < KP_ECC_LANES; lane = lane + 1) begin : g_syn
      kp_secded_syndrome u_syndrome (
          .code_in (bf_code_s1[lane*CODE_W+:CODE_W]),
          .syndrome(bf_syn_s1[lane*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  reg bf_valid_s2;
  reg [KP_CELL_W-1:0] bf_raw_s2;
  reg [KP_ECC_LANES*CHECK_W-1:0] bf_syn_s2;
  reg [KP_RS_W-1:0] bf_side_s2;
  wire bf_gclk_s2;
  integer lane_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid_s2 <= 1'b0;
    end else begin
      bf_valid_s2 <= bf_valid_s1;
    end
  end

  kp_clock_gate u_gate_s2 (
      .clk(clk),
      .gate_en(bf_valid_s1),
      .test_en(scan_en),
      .gate_clk(bf_gclk_s2)
  );

  always @(posedge bf_gclk_s2) begin
    for (lane_index = 0; lane_index < KP_ECC_LANES; lane_index = lane_index + 1) begin
      bf_raw_s2[lane_index*LANE_W+:LANE_W] <= bf_code_s1[lane_index*CODE_W+:LANE_W];
    end
    bf_syn_s2  <= bf_syn_s1;
    bf_side_s2 <= bf_side_s1;
  end

  // lane correction
  wire [KP_CELL_W-1:0] bf_data_s2;
  wire [KP_ECC_LANES-1:0] bf_single_s2;
  wire [KP_ECC_LANES-1:0] bf_double_s2;

  generate
    for (lane = 0; lane < KP_ECC_LANES; lane = lane + 1) begin : g_fix
      kp_secded_correct u_correct (
          .data_in   (bf_raw_s2[lane*LANE_W+:LANE_W]),
          .syndrome  (bf_syn_s2[lane*CHECK_W+:CHECK_W]),
          .data_out  (bf_data_s2[lane*LANE_W+:LANE_W]),
          .err_single(bf_single_s2[lane]),
          .err_double(bf_double_s2[lane])
      );
    end
  endgenerate

  // output register
  reg bf_valid_s3;
  reg bf_corr_s3;
  reg bf_uncorr_s3;
  reg [KP_CELL_W-1:0] bf_data_s3;
  reg [KP_RS_W-1:0] bf_side_s3;
  wire bf_gclk_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_valid_s3  <= 1'b0;
      bf_corr_s3   <= 1'b0;
      bf_uncorr_s3 <= 1'b0;
    end else begin
      bf_valid_s3  <= bf_valid_s2;
      bf_corr_s3   <= bf_valid_s2 && (|bf_single_s2);
      bf_uncorr_s3 <= bf_valid_s2 && (|bf_double_s2);
    end
  end

  kp_clock_gate u_gate_s3 (
      .clk(clk),
      .gate_en(bf_valid_s2),
      .test_en(scan_en),
      .gate_clk(bf_gclk_s3)
  );

  always @(posedge bf_gclk_s3) begin
    bf_data_s3 <= bf_data_s2;
    bf_side_s3 <= bf_side_s2;
  end

  assign bf_out_valid = bf_valid_s3;
  assign bf_out_data = bf_data_s3;
  assign bf_out_side = bf_side_s3;
  assign bf_out_ecc_err = bf_uncorr_s3;
  assign bf_ev_ecc_corr = bf_corr_s3;
  assign bf_ev_ecc_uncorr = bf_uncorr_s3;
  assign bf_out_busy = bf_valid_s0 || bf_valid_s1 || bf_valid_s2 || bf_valid_s3;

endmodule
