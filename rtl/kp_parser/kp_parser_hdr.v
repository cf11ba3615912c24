module kp_parser_hdr (
    hdr_cell,
    hdr_ntags,
    hdr_pcp,
    hdr_l3off,
    hdr_v4,
    hdr_v6,
    hdr_ihl,
    hdr_tclass,
    hdr_iplen,
    hdr_proto,
    hdr_frag
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [15:0] ETH_CTAG = 16'h8100;
  localparam [15:0] ETH_STAG = 16'h88A8;
  localparam [15:0] ETH_IPV4 = 16'h0800;
  localparam [15:0] ETH_IPV6 = 16'h86DD;
  localparam HDR_CELL_BYTES = 32;
  localparam IP_BYTES = 10;
  localparam [KP_L3OFF_W-1:0] L3_UNTAGGED = 5'd14;
  localparam [KP_L3OFF_W-1:0] L3_ONE_TAG = 5'd18;
  localparam [KP_L3OFF_W-1:0] L3_TWO_TAGS = 5'd22;

  // the addresses are not looked at
  // verilator lint_off UNUSEDSIGNAL
  input wire [HDR_CELL_BYTES*8-1:0] hdr_cell;
  // verilator lint_on UNUSEDSIGNAL
  output wire [1:0] hdr_ntags;
  output wire [2:0] hdr_pcp;
  output wire [KP_L3OFF_W-1:0] hdr_l3off;
  output wire hdr_v4;
  output wire hdr_v6;
  output wire [3:0] hdr_ihl;
  output wire [7:0] hdr_tclass;
  output wire [15:0] hdr_iplen;
  output wire [7:0] hdr_proto;
  output wire hdr_frag;

  // tag stack
  wire [15:0] etype0 = {hdr_cell[12*8+:8], hdr_cell[13*8+:8]};
  wire [15:0] etype1 = {hdr_cell[16*8+:8], hdr_cell[17*8+:8]};
  wire [15:0] etype2 = {hdr_cell[20*8+:8], hdr_cell[21*8+:8]};
  wire tag0 = (etype0 == ETH_CTAG) || (etype0 == ETH_STAG);
  wire tag1 = tag0 && ((etype1 == ETH_CTAG) || (etype1 == ETH_STAG));
  wire tag2 = tag1 && ((etype2 == ETH_CTAG) || (etype2 == ETH_STAG));
  wire [15:0] etype = tag1 ? etype2 : (tag0 ? etype1 : etype0);

  assign hdr_ntags = tag2 ? 2'd3 : (tag1 ? 2'd2 : (tag0 ? 2'd1 : 2'd0));
  assign hdr_pcp   = tag0 ? hdr_cell[14*8+5+:3] : 3'd0;
  assign hdr_l3off = tag1 ? L3_TWO_TAGS : (tag0 ? L3_ONE_TAG : L3_UNTAGGED);

  // fixed ip header bytes
  // verilator lint_off UNUSEDSIGNAL
  wire [IP_BYTES*8-1:0] ip = tag1 ? hdr_cell[22*8+:IP_BYTES*8]
                          : (tag0 ? hdr_cell[18*8+:IP_BYTES*8] : hdr_cell[14*8+:IP_BYTES*8]);
  // verilator lint_on UNUSEDSIGNAL

  assign hdr_v4 = !tag2 && (etype == ETH_IPV4);
  assign hdr_v6 = !tag2 && (etype == ETH_IPV6);
  assign hdr_ihl = ip[3:0];
  assign hdr_tclass = hdr_v4 ? ip[1*8+:8] : {ip[3:0], ip[1*8+4+:4]};
  assign hdr_iplen = hdr_v4 ? {ip[2*8+:8], ip[3*8+:8]} : {ip[4*8+:8], ip[5*8+:8]};
  assign hdr_proto = hdr_v4 ? ip[9*8+:8] : ip[6*8+:8];
  assign hdr_frag = ip[6*8+5] || (ip[6*8+:5] != 5'd0) || (ip[7*8+:8] != 8'd0);

endmodule
