module kp_sched_fmt_chk #(
    parameter int TM_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic bf_out_valid,
    input logic sc_in_first,
    input logic sc_in_fcs_only,
    input logic sc_hold_valid_s1,
    input logic sc_hold_last_s1,
    input logic sc_hold_first_s1,
    input logic sc_tm_valid,
    input logic sc_tm_pop,
    input logic sc_tm_full,
    input logic sc_tm_empty,
    input logic [TM_W-1:0] sc_tm_head,
    input logic sc_pkt_telem_q,
    input logic sc_tt_split,
    input logic sc_fmt_wr_valid,
    input logic sc_fmt_wr_last,
    input logic [95:0] sc_fmt_wr_user
);

  localparam int HM_TELEM = 93;

  // cells of one packet arrive back to back behind the held beat
  a_fcs_only_held :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_in_fcs_only |-> sc_hold_valid_s1 && !sc_hold_last_s1);

  a_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_out_valid && sc_in_first |-> !sc_hold_valid_s1 || sc_hold_last_s1);

  a_middle_after_middle :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_out_valid && !sc_in_first |-> sc_hold_valid_s1 && !sc_hold_last_s1);

  // one telemetry entry per packet, written ahead of its first cell
  a_tm_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) sc_tm_valid |-> !sc_tm_full);

  a_tm_present :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) sc_tm_pop |-> !sc_tm_empty);

  // the flag of a first beat is the enable its packet took from the queue
  logic popped_en;

  always_ff @(posedge clk) begin
    if (sc_tm_pop) popped_en <= sc_tm_head[TM_W-1];
  end

  a_tm_packet_enable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_fmt_wr_valid |-> sc_pkt_telem_q == popped_en);

  a_tm_flag_first :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_fmt_wr_valid |-> sc_fmt_wr_user[HM_TELEM] == (sc_hold_first_s1 && popped_en));

  // a stamped packet has no fcs-only cell, and its trailer is split only ahead of its last cell
  a_tm_no_fcs_drop :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_in_fcs_only |-> !sc_pkt_telem_q);

  a_tm_split_not_last :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_tt_split |-> sc_fmt_wr_valid && !sc_fmt_wr_last);

endmodule

bind kp_sched_fmt kp_sched_fmt_chk #(
    .TM_W(TM_W)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bf_out_valid    (bf_out_valid),
    .sc_in_first     (sc_in_first),
    .sc_in_fcs_only  (sc_in_fcs_only),
    .sc_hold_valid_s1(sc_hold_valid_s1),
    .sc_hold_last_s1 (sc_hold_last_s1),
    .sc_hold_first_s1(sc_hold_first_s1),
    .sc_tm_valid     (sc_tm_valid),
    .sc_tm_pop       (sc_tm_pop),
    .sc_tm_full      (sc_tm_full),
    .sc_tm_empty     (sc_tm_empty),
    .sc_tm_head      (sc_tm_head),
    .sc_pkt_telem_q  (sc_pkt_telem_q),
    .sc_tt_split     (sc_tt_split),
    .sc_fmt_wr_valid (sc_fmt_wr_valid),
    .sc_fmt_wr_last  (sc_fmt_wr_last),
    .sc_fmt_wr_user  (sc_fmt_wr_user)
);
