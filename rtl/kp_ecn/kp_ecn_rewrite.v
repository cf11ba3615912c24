module kp_ecn_rewrite (
    rw_data_in,
    rw_ipv,
    rw_l3off,
    rw_mark,
    rw_data_out
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BYTE_W = 8;
  localparam WORD_W = 16;
  localparam INDEX_W = 9;
  localparam TOS_OFF = 1;
  localparam CSUM_HI_OFF = 10;
  localparam CSUM_LO_OFF = 11;
  localparam V6_TC_LO_OFF = 1;

  input wire [KP_CELL_W-1:0] rw_data_in;
  input wire [1:0] rw_ipv;
  input wire [KP_L3OFF_W-1:0] rw_l3off;
  input wire rw_mark;
  output reg [KP_CELL_W-1:0] rw_data_out;

  // byte positions
  wire [INDEX_W-1:0] rw_l3_base = {{(INDEX_W - KP_L3OFF_W) {1'b0}}, rw_l3off};
  wire [INDEX_W-1:0] rw_ver_bit = rw_l3_base << 3;
  wire [INDEX_W-1:0] rw_tos_bit = (rw_l3_base + TOS_OFF[INDEX_W-1:0]) << 3;
  wire [INDEX_W-1:0] rw_csum_hi_bit = (rw_l3_base + CSUM_HI_OFF[INDEX_W-1:0]) << 3;
  wire [INDEX_W-1:0] rw_csum_lo_bit = (rw_l3_base + CSUM_LO_OFF[INDEX_W-1:0]) << 3;
  wire [INDEX_W-1:0] rw_tc_lo_bit = (rw_l3_base + V6_TC_LO_OFF[INDEX_W-1:0]) << 3;

  wire [BYTE_W-1:0] rw_ver_byte = rw_data_in[rw_ver_bit+:BYTE_W];
  wire [BYTE_W-1:0] rw_tos = rw_data_in[rw_tos_bit+:BYTE_W];
  wire [WORD_W-1:0] rw_csum_old = {
    rw_data_in[rw_csum_hi_bit+:BYTE_W], rw_data_in[rw_csum_lo_bit+:BYTE_W]
  };
  wire [BYTE_W-1:0] rw_tc_lo = rw_data_in[rw_tc_lo_bit+:BYTE_W];

  // ecn fields
  wire [1:0] rw_v4_ecn = rw_tos[1:0];
  wire [1:0] rw_v6_ecn = rw_tc_lo[5:4];
  wire rw_v4_ect = (rw_v4_ecn == KP_ECN_ECT0) || (rw_v4_ecn == KP_ECN_ECT1);
  wire rw_v6_ect = (rw_v6_ecn == KP_ECN_ECT0) || (rw_v6_ecn == KP_ECN_ECT1);
  wire rw_do_v4 = rw_mark && (rw_ipv == KP_IPV_4) && rw_v4_ect;
  wire rw_do_v6 = rw_mark && (rw_ipv == KP_IPV_6) && rw_v6_ect;

  wire [BYTE_W-1:0] rw_tos_new = {rw_tos[7:2], KP_ECN_CE};
  wire [BYTE_W-1:0] rw_tc_lo_new = {rw_tc_lo[7:6], KP_ECN_CE, rw_tc_lo[3:0]};

  // incremental checksum, hc' = ~(~hc + ~m + m')
  wire [WORD_W-1:0] rw_word_old = {rw_ver_byte, rw_tos};
  wire [WORD_W-1:0] rw_word_new = {rw_ver_byte, rw_tos_new};
  wire [WORD_W:0] rw_sum_a = {1'b0, ~rw_csum_old} + {1'b0, ~rw_word_old};
  wire [WORD_W-1:0] rw_fold_a = rw_sum_a[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, rw_sum_a[WORD_W]};
  wire [WORD_W:0] rw_sum_b = {1'b0, rw_fold_a} + {1'b0, rw_word_new};
  wire [WORD_W-1:0] rw_fold_b = rw_sum_b[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, rw_sum_b[WORD_W]};
  wire [WORD_W-1:0] rw_csum_new = ~rw_fold_b;

  // output bytes
  always @(*) begin
    rw_data_out = rw_data_in;
    if (rw_do_v4) begin
      rw_data_out[rw_tos_bit+:BYTE_W] = rw_tos_new;
      rw_data_out[rw_csum_hi_bit+:BYTE_W] = rw_csum_new[15:8];
      rw_data_out[rw_csum_lo_bit+:BYTE_W] = rw_csum_new[7:0];
    end
    if (rw_do_v6) begin
      rw_data_out[rw_tc_lo_bit+:BYTE_W] = rw_tc_lo_new;
    end
  end

endmodule
