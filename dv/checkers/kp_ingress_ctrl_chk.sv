module kp_ingress_ctrl_chk #(
    parameter int COUNT_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               beat_valid,
    input logic               beat_last,
    input logic               frame_idle,
    input logic               ctrl_beat,
    input logic               ctrl_end,
    input logic               open_q,
    input logic [COUNT_W-1:0] count_q,
    input logic [COUNT_W-1:0] count_total,
    input logic               ctrl_runt,
    input logic               ctrl_fcs,
    input logic               ctrl_pause,
    input logic               ctrl_discard,
    input logic               ctrl_first,
    input logic               header_match,
    input logic [       47:0] beat_dest,
    input logic [       47:0] mac_addr
);

  localparam int MIN_FRAME = 64;
  localparam logic [47:0] PFC_GROUP = 48'h0180_C200_0001;

  // exactly one outcome for each control frame, at its last beat
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ctrl_end |-> $onehot({ctrl_runt, ctrl_fcs, ctrl_pause, ctrl_discard}));

  a_outcome_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      !ctrl_end |-> {ctrl_runt, ctrl_fcs, ctrl_pause, ctrl_discard} == 4'd0);

  // frame state
  a_idle_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ctrl_end |=> !open_q);

  a_open_inside :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ctrl_beat && !beat_last |=> open_q);

  a_open_takes_beats :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) open_q && beat_valid |-> ctrl_beat);

  // the data frame state stays idle through a control frame
  a_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) open_q |-> frame_idle);

  // length rules
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) count_q <= MIN_FRAME + 1);

  a_pause_exact :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ctrl_pause |-> count_total == MIN_FRAME);

  a_runt_short :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ctrl_runt |-> count_total < MIN_FRAME);

  // a header taken on the port's own address needs an address that is set
  a_own_address_set :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ctrl_first && header_match && (beat_dest != PFC_GROUP) |-> mac_addr != 48'd0);

endmodule

bind kp_ingress_ctrl kp_ingress_ctrl_chk #(
    .COUNT_W(COUNT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_valid  (beat_valid),
    .beat_last   (beat_last),
    .frame_idle  (frame_idle),
    .ctrl_beat   (ctrl_beat),
    .ctrl_end    (ctrl_end),
    .open_q      (open_q),
    .count_q     (count_q),
    .count_total (count_total),
    .ctrl_runt   (ctrl_runt),
    .ctrl_fcs    (ctrl_fcs),
    .ctrl_pause  (ctrl_pause),
    .ctrl_discard(ctrl_discard),
    .ctrl_first  (ctrl_first),
    .header_match(header_match),
    .beat_dest   (beat_dest),
    .mac_addr    (mac_addr)
);
