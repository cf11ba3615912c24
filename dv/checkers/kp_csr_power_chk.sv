module kp_csr_power_chk (
    input logic clk,
    input logic rst_n,
    input logic qreqn,
    input logic qreqn_sync,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,
    input logic quiet,
    input logic cs_qstopped,
    input logic cs_rx_hold,
    input logic [15:0] tick_div,
    input logic cs_tick
);

  // synchronizer, two registers
  a_qreqn_sync :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $past(
      rst_n, 2
  ) |-> qreqn_sync == $past(
      qreqn, 2
  ));

  // qacceptn and qdeny low in every cycle of the reset
  a_reset_stopped :
  assert property (@(posedge clk) disable iff (kp_scan_pkg::scan_dirty) !rst_n |-> !qacceptn && !qdeny);

  // q-channel handshake, on the synchronized request
  a_not_accept_and_deny :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(!qacceptn && qdeny));

  a_accept_on_request :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $fell(
      qacceptn
  ) |-> !$past(
      qreqn_sync
  ) && $past(
      quiet
  ));

  a_exit_on_release :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $rose(qacceptn) |-> $past(qreqn_sync));

  a_deny_on_request :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $rose(
      qdeny
  ) |-> !$past(
      qreqn_sync
  ) && !$past(
      quiet
  ));

  a_deny_until_release :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qdeny && !qreqn_sync |=> qdeny);

  a_stopped_until_release :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !qacceptn && !qreqn_sync |=> !qacceptn);

  a_stopped_state :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qstopped == !qacceptn);

  a_stopped_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qstopped |-> cs_rx_hold);

  a_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) quiet |-> !qactive);

  // the tick is one cycle wide unless the divider is below two
  a_tick_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_tick && $past(
      cs_tick
  ) && $past(
      rst_n, 2
  ) |-> $past(
      tick_div
  ) < 16'd2);

endmodule

bind kp_csr_power kp_csr_power_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .qreqn(qreqn),
    .qreqn_sync(qreqn_sync),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .qactive(qactive),
    .quiet(quiet),
    .cs_qstopped(cs_qstopped),
    .cs_rx_hold(cs_rx_hold),
    .tick_div(tick_div),
    .cs_tick(cs_tick)
);
