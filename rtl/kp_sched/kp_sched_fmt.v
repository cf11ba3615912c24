module kp_sched_fmt (
  clk,
  rst_n,
  scan_en,
  bf_out_valid,
  bf_out_data,
  bf_out_side,
  bf_out_ecc_err,
  sc_tm_valid,
  sc_tm_en,
  sc_tm_deq,
  sc_fmt_wr_valid,
  sc_fmt_wr_data,
  sc_fmt_wr_bytes,
  sc_fmt_wr_last,
  sc_fmt_wr_user,
  sc_fmt_drop
);

  // verilator lint_off UNUSEDPARAM
`include "kp_params.vh"
`include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FCS_BYTES = 4;
  localparam [KP_CELL_BYTES_W-1:0] FCS_BYTES_W = FCS_BYTES;
  localparam [KP_CELL_BYTES_W-1:0] FULL_BYTES = KP_CELL_BYTES;
  localparam [KP_CELL_BYTES_W-1:0] FCS_SPAN_BASE = KP_CELL_BYTES - FCS_BYTES;
  localparam BYTE_W = 8;
  localparam TM_W = 1 + KP_DEPTH_W;
  localparam TM_DEPTH = 4;
  localparam TT_BYTES = KP_TT_W / BYTE_W;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire bf_out_valid;
  input wire [KP_CELL_W-1:0] bf_out_data;
  input wire [KP_RS_W-1:0] bf_out_side;
  input wire bf_out_ecc_err;
  input wire sc_tm_valid;
  input wire sc_tm_en;
  input wire [KP_DEPTH_W-1:0] sc_tm_deq;
  output wire sc_fmt_wr_valid;
  output wire [KP_CELL_W-1:0] sc_fmt_wr_data;
  output wire [KP_CELL_BYTES_W-1:0] sc_fmt_wr_bytes;
  output wire sc_fmt_wr_last;
  output wire [KP_HOST_USER_W-1:0] sc_fmt_wr_user;
  output wire sc_fmt_drop;

  // arriving cell
  wire sc_in_first = bf_out_side[KP_RS_FIRST];
  wire sc_in_last = bf_out_side[KP_RS_LAST];
  wire [KP_CELL_BYTES_W-1:0] sc_in_bytes = bf_out_side[KP_RS_BYTES_LSB+:KP_CELL_BYTES_W];
  wire [KP_HM_META_W-1:0] sc_in_meta = bf_out_side[KP_RS_META_LSB+:KP_HM_META_W];
  wire [1:0] sc_in_ipv = bf_out_side[KP_RS_IPV_LSB+:2];
  wire [KP_L3OFF_W-1:0] sc_in_l3off = bf_out_side[KP_RS_L3OFF_LSB+:KP_L3OFF_W];
  wire [KP_DEPTH_W-1:0] sc_in_enq = bf_out_side[KP_RS_ENQD_LSB+:KP_DEPTH_W];

  // enable and dequeue depth of each packet, in read order
  /* verilator lint_off UNUSEDSIGNAL */
  wire sc_tm_ready;
  wire sc_tm_head_valid;
  wire [$clog2(TM_DEPTH):0] sc_tm_count;
  wire sc_tm_full;
  wire sc_tm_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TM_W-1:0] sc_tm_head;
  wire sc_tm_pop = bf_out_valid && sc_in_first;

  kp_fifo #(
    .WIDTH(TM_W),
    .DEPTH(TM_DEPTH)
  ) u_tm_fifo (
    .clk(clk),
    .rst_n(rst_n),
    .scan_en(scan_en),
    .wr_valid(sc_tm_valid),
    .wr_ready(sc_tm_ready),
    .wr_data({sc_tm_en, sc_tm_deq}),
    .rd_valid(sc_tm_head_valid),
    .rd_ready(sc_tm_pop),
    .rd_data(sc_tm_head),
    .count(sc_tm_count),
    .full(sc_tm_full),
    .empty(sc_tm_empty)
  );

  // packet state, taken with the first cell
  wire sc_pkt_clk;
  wire sc_depth_clk;
  reg sc_pkt_telem_q;
  reg [KP_DEPTH_W-1:0] sc_pkt_enq_q;
  reg [KP_DEPTH_W-1:0] sc_pkt_deq_q;

  kp_clock_gate u_pkt_gate (
    .clk(clk),
    .gate_en(sc_tm_pop),
    .test_en(scan_en),
    .gate_clk(sc_pkt_clk)
  );

  kp_clock_gate u_depth_gate (
    .clk(clk),
    .gate_en(sc_tm_pop && sc_tm_head[KP_DEPTH_W]),
    .test_en(scan_en),
    .gate_clk(sc_depth_clk)
  );

  always @(posedge sc_pkt_clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_pkt_telem_q <= 1'b0;
    end else begin
      sc_pkt_telem_q <= sc_tm_head[KP_DEPTH_W];
    end
  end

  always @(posedge sc_depth_clk) begin
    sc_pkt_enq_q <= sc_in_enq;
    sc_pkt_deq_q <= sc_tm_head[KP_DEPTH_W-1:0];
  end

  // a last cell of FCS bytes only gives no beat and ends the beat held before it,
  // except in a packet with a trailer, where it is a beat of its own
  wire sc_in_fcs_only = bf_out_valid && sc_in_last && !sc_in_first && (sc_in_bytes <= FCS_BYTES_W) &&
      !sc_pkt_telem_q;
  wire sc_in_load = bf_out_valid && !sc_in_fcs_only;

  wire [KP_CELL_BYTES_W-1:0] sc_in_hold_bytes = sc_in_last ? sc_in_bytes : FULL_BYTES;

  // hold stage, one beat waiting for the next cell of its packet
  reg sc_hold_valid_s1;
  reg sc_hold_last_s1;
  reg sc_hold_ecc_s1;
  reg sc_hold_first_s1;
  wire [KP_CELL_W-1:0] sc_hold_data_s1;
  reg [KP_CELL_BYTES_W-1:0] sc_hold_bytes_s1;
  reg [KP_HM_META_W-1:0] sc_hold_meta_s1;

  wire sc_hold_flush = sc_hold_valid_s1 && (bf_out_valid || sc_hold_last_s1);
  wire sc_hold_ecc_next = (!sc_in_first && sc_hold_ecc_s1) || bf_out_ecc_err;
  wire sc_flag_clk;

  // hold flags, clocked on a load or a flush
  kp_clock_gate u_flag_gate (
    .clk(clk),
    .gate_en(sc_in_load || sc_hold_flush),
    .test_en(scan_en),
    .gate_clk(sc_flag_clk)
  );

  always @(posedge sc_flag_clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_hold_valid_s1 <= 1'b0;
      sc_hold_last_s1 <= 1'b0;
      sc_hold_ecc_s1 <= 1'b0;
    end else begin
      if (sc_in_load) begin
        sc_hold_valid_s1 <= 1'b1;
        sc_hold_last_s1 <= sc_in_last;
        sc_hold_ecc_s1 <= sc_hold_ecc_next;
      end else if (sc_hold_flush) begin
        sc_hold_valid_s1 <= 1'b0;
      end
    end
  end

  // hold data, clocked only on a load
  wire sc_hold_clk;

  kp_clock_gate u_hold_gate (
    .clk(clk),
    .gate_en(sc_in_load),
    .test_en(scan_en),
    .gate_clk(sc_hold_clk)
  );

  // ce rewrite on the first cell; the field bytes are formed on the way in and put
  // in place on the way out of the hold register
  kp_ecn_rewrite u_rewrite (
    .rw_clk(sc_hold_clk),
    .rw_data_in(bf_out_data),
    .rw_ipv(sc_in_ipv),
    .rw_l3off(sc_in_l3off),
    .rw_mark(sc_in_first && sc_in_meta[KP_HM_MARK]),
    .rw_data_out(sc_hold_data_s1)
  );

  always @(posedge sc_hold_clk) begin
    sc_hold_first_s1 <= sc_in_first;
    sc_hold_bytes_s1 <= sc_in_hold_bytes;
    sc_hold_meta_s1 <= sc_in_first ? sc_in_meta : {KP_HM_META_W{1'b0}};
  end

  // trailer in place of the fcs
  // A last beat holds the trailer up to its byte count. When the last cell
  // holds b < 4 bytes, the beat ahead of it takes the first 4 - b trailer
  // bytes, and the trailer end is then counted as 64 + b from its start.
  wire [KP_TT_W-1:0] sc_tt_word;
  wire sc_tt_split = bf_out_valid && sc_in_last && !sc_in_first && (sc_in_bytes < FCS_BYTES_W) && sc_pkt_telem_q;
  wire sc_tt_here = sc_hold_last_s1 && sc_pkt_telem_q;
  wire [KP_CELL_BYTES_W-1:0] sc_tt_end = sc_tt_split ? (FULL_BYTES + sc_in_bytes) : sc_hold_bytes_s1;
  wire [KP_CELL_W-1:0] sc_wr_data;

  assign sc_tt_word[KP_TT_W-1:KP_TT_ENQD_LSB+KP_DEPTH_W] = {(KP_TT_W - KP_TT_ENQD_LSB - KP_DEPTH_W) {1'b0}};
  assign sc_tt_word[KP_TT_ENQD_LSB+:KP_DEPTH_W] = sc_pkt_enq_q;
  assign sc_tt_word[KP_TT_DEQD_LSB+:KP_DEPTH_W] = sc_pkt_deq_q;

  wire sc_tt_on = sc_tt_here || sc_tt_split;

  // trailer bytes in wire order, most significant first
  wire [KP_TT_W-1:0] sc_tt_lanes;

  genvar byte_index;
  genvar t;
  generate
    for (t = 0; t < TT_BYTES; t = t + 1) begin : g_lane
      assign sc_tt_lanes[t*BYTE_W+:BYTE_W] = sc_tt_word[KP_TT_W-(t+1)*BYTE_W+:BYTE_W];
    end

    for (byte_index = 0; byte_index < KP_CELL_BYTES; byte_index = byte_index + 1) begin : g_byte
      wire [TT_BYTES-1:0] at;
      wire [BYTE_W-1:0] held = sc_hold_data_s1[byte_index*BYTE_W+:BYTE_W];
      reg [BYTE_W-1:0] byte_out;
      integer lane;

      // the byte holds trailer byte t when the trailer ends at byte_index + 4 - t
      for (t = 0; t < TT_BYTES; t = t + 1) begin : g_at
        localparam [KP_CELL_BYTES_W-1:0] END = byte_index + TT_BYTES - t;
        assign at[t] = sc_tt_on && (sc_tt_end == END);
      end

      always @(*) begin
        byte_out = held;
        for (lane = TT_BYTES - 1; lane >= 0; lane = lane - 1) begin
          if (at[lane]) begin
            byte_out = sc_tt_lanes[lane*BYTE_W+:BYTE_W];
          end
        end
      end

      assign sc_wr_data[byte_index*BYTE_W+:BYTE_W] = byte_out;
    end
  endgenerate

  // buffer entry
  wire sc_wr_last = sc_hold_last_s1 || sc_in_fcs_only;
  wire sc_wr_ecc = sc_hold_ecc_s1 || (sc_in_fcs_only && bf_out_ecc_err);
  wire [KP_CELL_BYTES_W-1:0] sc_hold_out_bytes = (sc_hold_last_s1 && !sc_pkt_telem_q) ?
      (sc_hold_bytes_s1 - FCS_BYTES_W) : sc_hold_bytes_s1;
  wire [KP_CELL_BYTES_W-1:0] sc_wr_bytes = sc_in_fcs_only ? (FCS_SPAN_BASE + sc_in_bytes) : sc_hold_out_bytes;
  wire [KP_HOST_USER_W-1:0] sc_wr_user;

  assign sc_wr_user[KP_HM_META_W-1:0] = sc_hold_meta_s1;
  assign sc_wr_user[KP_HM_TELEM] = sc_hold_first_s1 && sc_pkt_telem_q;
  assign sc_wr_user[KP_HM_ECC-1:KP_HM_TELEM+1] = {(KP_HM_ECC - KP_HM_TELEM - 1) {1'b0}};
  assign sc_wr_user[KP_HM_ECC] = sc_wr_last && sc_wr_ecc;

  assign sc_fmt_wr_valid = sc_hold_flush;
  assign sc_fmt_wr_data = sc_wr_data;
  assign sc_fmt_wr_bytes = sc_wr_bytes;
  assign sc_fmt_wr_last = sc_wr_last;
  assign sc_fmt_wr_user = sc_wr_user;
  assign sc_fmt_drop = sc_in_fcs_only;

endmodule
