module kp_sched_fmt_cov #(
    parameter int TM_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic sc_tm_pop,
    input logic [TM_W-1:0] sc_tm_head,
    input logic [13:0] sc_in_len,
    input logic sc_fmt_wr_valid,
    input logic sc_tt_split,
    input logic sc_tt_here,
    input logic [6:0] sc_hold_bytes_s1
);

  localparam int OTHER = -1;
  localparam int ONE_BEAT = 0;
  localparam int TWO_BEATS = 1;

  // a packet at its first cell, by the frame length modulo 64 that places its trailer
  covergroup cg_telem with function sample (int length_class, bit stamped, bit one_cell, bit follows);
    cp_class: coverpoint length_class {
      bins mod_61 = {61};
      bins mod_62 = {62};
      bins mod_63 = {63};
      bins mod_0 = {0};
      bins other = {OTHER};
    }
    cp_stamped: coverpoint stamped {
      bins off = {1'b0};
      bins on = {1'b1};
    }
    cp_one_cell: coverpoint one_cell {
      bins one_cell = {1'b1};
      bins more = {1'b0};
    }
    cp_follows: coverpoint follows {
      bins back_to_back = {1'b1};
      bins gap = {1'b0};
    }
    x_class_stamped: cross cp_class, cp_stamped;
    x_one_cell_stamped: cross cp_one_cell, cp_stamped;
    x_follows_stamped: cross cp_follows, cp_stamped;
  endgroup

  // the beats that carry a trailer
  covergroup cg_telem_trailer with function sample (int kind);
    cp_kind: coverpoint kind {
      bins one_beat = {ONE_BEAT};
      bins two_beats = {TWO_BEATS};
    }
  endgroup

  cg_telem u_telem = new();
  cg_telem_trailer u_trailer = new();
  logic popped_q;

  always @(posedge clk) begin
    if (rst_n && sc_tm_pop) begin
      u_telem.sample((sc_in_len % 64 >= 61 || sc_in_len % 64 == 0) ? int'(sc_in_len % 64) : OTHER,
                     sc_tm_head[TM_W-1], sc_in_len <= 60, popped_q);
    end
    if (rst_n && sc_fmt_wr_valid && sc_tt_split) u_trailer.sample(TWO_BEATS);
    if (rst_n && sc_fmt_wr_valid && sc_tt_here && sc_hold_bytes_s1 >= 7'd4) u_trailer.sample(ONE_BEAT);
    popped_q <= rst_n && sc_tm_pop;
  end

endmodule

bind kp_sched_fmt kp_sched_fmt_cov #(
    .TM_W(TM_W)
) u_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .sc_tm_pop       (sc_tm_pop),
    .sc_tm_head      (sc_tm_head),
    .sc_in_len       (sc_in_meta[KP_HM_LEN_LSB+:KP_LEN_W]),
    .sc_fmt_wr_valid (sc_fmt_wr_valid),
    .sc_tt_split     (sc_tt_split),
    .sc_tt_here      (sc_tt_here),
    .sc_hold_bytes_s1(sc_hold_bytes_s1)
);
