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
  localparam WINDOW_BYTES = 12;
  localparam WINDOW_W = WINDOW_BYTES * BYTE_W;
  localparam SHIFT_W = KP_L3OFF_W + 3;

  input wire [KP_CELL_W-1:0] rw_data_in;
  input wire [1:0] rw_ipv;
  input wire [KP_L3OFF_W-1:0] rw_l3off;
  input wire rw_mark;
  output wire [KP_CELL_W-1:0] rw_data_out;

  // first twelve bytes of the ip header, shifted down so no index can leave the cell
  wire [SHIFT_W-1:0] rw_shift = {rw_l3off, 3'b000};
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_CELL_W-1:0] rw_down = rw_data_in >> rw_shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [WINDOW_W-1:0] rw_window = rw_down[WINDOW_W-1:0];

  wire [BYTE_W-1:0] rw_byte0 = rw_window[0+:BYTE_W];
  wire [BYTE_W-1:0] rw_byte1 = rw_window[BYTE_W+:BYTE_W];
  wire [WORD_W-1:0] rw_csum_old = {rw_window[10*BYTE_W+:BYTE_W], rw_window[11*BYTE_W+:BYTE_W]};

  // ecn fields: ipv4 tos bits 1:0, ipv6 traffic class bits 1:0 in bits 5:4 of byte 1
  wire [1:0] rw_v4_ecn = rw_byte1[1:0];
  wire [1:0] rw_v6_ecn = rw_byte1[5:4];
  wire rw_v4_ect = (rw_v4_ecn == KP_ECN_ECT0) || (rw_v4_ecn == KP_ECN_ECT1);
  wire rw_v6_ect = (rw_v6_ecn == KP_ECN_ECT0) || (rw_v6_ecn == KP_ECN_ECT1);
  wire rw_do_v4 = rw_mark && (rw_ipv == KP_IPV_4) && rw_v4_ect;
  wire rw_do_v6 = rw_mark && (rw_ipv == KP_IPV_6) && rw_v6_ect;

  wire [BYTE_W-1:0] rw_tos_new = {rw_byte1[7:2], KP_ECN_CE};
  wire [BYTE_W-1:0] rw_tc_new = {rw_byte1[7:6], KP_ECN_CE, rw_byte1[3:0]};

  // incremental checksum, hc' = ~(~hc + ~m + m')
  wire [WORD_W-1:0] rw_word_old = {rw_byte0, rw_byte1};
  wire [WORD_W-1:0] rw_word_new = {rw_byte0, rw_tos_new};
  wire [WORD_W:0] rw_sum_a = {1'b0, ~rw_csum_old} + {1'b0, ~rw_word_old};
  wire [WORD_W-1:0] rw_fold_a = rw_sum_a[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, rw_sum_a[WORD_W]};
  wire [WORD_W:0] rw_sum_b = {1'b0, rw_fold_a} + {1'b0, rw_word_new};
  wire [WORD_W-1:0] rw_fold_b = rw_sum_b[WORD_W-1:0] + {{(WORD_W - 1) {1'b0}}, rw_sum_b[WORD_W]};
  wire [WORD_W-1:0] rw_csum_new = ~rw_fold_b;

  // rewritten window
  reg [WINDOW_W-1:0] rw_window_new;

  always @(*) begin
    rw_window_new = rw_window;
    if (rw_do_v4) begin
      rw_window_new[BYTE_W+:BYTE_W] = rw_tos_new;
      rw_window_new[10*BYTE_W+:BYTE_W] = rw_csum_new[15:8];
      rw_window_new[11*BYTE_W+:BYTE_W] = rw_csum_new[7:0];
    end else if (rw_do_v6) begin
      rw_window_new[BYTE_W+:BYTE_W] = rw_tc_new;
    end
  end

  // put the window back in place
  wire [KP_CELL_W-1:0] rw_keep = ~({{(KP_CELL_W - WINDOW_W) {1'b0}}, {WINDOW_W{1'b1}}} << rw_shift);
  wire [KP_CELL_W-1:0] rw_insert = {{(KP_CELL_W - WINDOW_W) {1'b0}}, rw_window_new} << rw_shift;

  assign rw_data_out = (rw_data_in & rw_keep) | rw_insert;

endmodule
