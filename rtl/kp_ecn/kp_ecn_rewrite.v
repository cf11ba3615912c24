module kp_ecn_rewrite (
    rw_clk,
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
  localparam CELL_BYTES = KP_CELL_W / BYTE_W;
  localparam POS_W = $clog2(CELL_BYTES);
  localparam SHIFT_W = KP_L3OFF_W + 3;
  localparam TOS_BYTE = 1;
  localparam CSUM_BYTE = 10;
  localparam [POS_W-1:0] TOS_POS = TOS_BYTE;
  localparam [POS_W-1:0] CSUM_HIGH_POS = CSUM_BYTE;
  localparam [POS_W-1:0] CSUM_LOW_POS = CSUM_BYTE + 1;

  input wire rw_clk;
  input wire [KP_CELL_W-1:0] rw_data_in;
  input wire [1:0] rw_ipv;
  input wire [KP_L3OFF_W-1:0] rw_l3off;
  input wire rw_mark;
  output wire [KP_CELL_W-1:0] rw_data_out;

  // ip header shifted down so no index can leave the cell
  wire [SHIFT_W-1:0] rw_shift = {rw_l3off, 3'b000};
  // verilator lint_off UNUSEDSIGNAL
  wire [KP_CELL_W-1:0] rw_down = rw_data_in >> rw_shift;
  // verilator lint_on UNUSEDSIGNAL

  wire [BYTE_W-1:0] rw_byte1 = rw_down[TOS_BYTE*BYTE_W+:BYTE_W];
  wire [WORD_W-1:0] rw_csum_old = {rw_down[CSUM_BYTE*BYTE_W+:BYTE_W], rw_down[(CSUM_BYTE+1)*BYTE_W+:BYTE_W]};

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
  // Only the ECN bits of m change, so ~m + m' is the step 3 - ECN (one or two), and
  // the update reduces to a subtract of that step with an end-around borrow.
  wire [1:0] rw_step = KP_ECN_CE - rw_v4_ecn;
  wire [WORD_W:0] rw_csum_diff = {1'b0, rw_csum_old} - {{(WORD_W - 1) {1'b0}}, rw_step};
  wire [WORD_W-1:0] rw_csum_new = rw_csum_diff[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, rw_csum_diff[WORD_W]};

  // held cell with the new field bytes beside it
  reg [KP_CELL_W-1:0] rw_data_s1;
  reg [KP_L3OFF_W-1:0] rw_l3off_s1;
  reg rw_put_tos_s1;
  reg rw_put_csum_s1;
  reg [BYTE_W-1:0] rw_tos_s1;
  reg [WORD_W-1:0] rw_csum_s1;

  always @(posedge rw_clk) begin
    rw_data_s1 <= rw_data_in;
    rw_l3off_s1 <= rw_l3off;
    rw_put_tos_s1 <= rw_do_v4 || rw_do_v6;
    rw_put_csum_s1 <= rw_do_v4;
    rw_tos_s1 <= rw_do_v4 ? rw_tos_new : rw_tc_new;
    rw_csum_s1 <= rw_csum_new;
  end

  // field bytes put back in place
  wire [POS_W-1:0] rw_base_s1 = {{(POS_W - KP_L3OFF_W) {1'b0}}, rw_l3off_s1};
  wire [POS_W-1:0] rw_tos_pos_s1 = rw_base_s1 + TOS_POS;
  wire [POS_W-1:0] rw_high_pos_s1 = rw_base_s1 + CSUM_HIGH_POS;
  wire [POS_W-1:0] rw_low_pos_s1 = rw_base_s1 + CSUM_LOW_POS;

  genvar j;
  generate
    for (j = 0; j < CELL_BYTES; j = j + 1) begin : g_byte
      localparam [POS_W-1:0] POS = j;
      wire at_tos = rw_put_tos_s1 && (rw_tos_pos_s1 == POS);
      wire at_csum_high = rw_put_csum_s1 && (rw_high_pos_s1 == POS);
      wire at_csum_low = rw_put_csum_s1 && (rw_low_pos_s1 == POS);
      wire [BYTE_W-1:0] held = rw_data_s1[j*BYTE_W+:BYTE_W];

      assign rw_data_out[j*BYTE_W+:BYTE_W] = at_tos ? rw_tos_s1 :
                                             at_csum_high ? rw_csum_s1[WORD_W-1:BYTE_W] :
                                             at_csum_low ? rw_csum_s1[BYTE_W-1:0] : held;
    end
  endgenerate

endmodule
